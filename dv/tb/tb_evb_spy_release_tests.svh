// Spy release and record status tests

localparam int unsigned ReleaseFragWords = 8 * CellWords;
localparam int unsigned ReleaseWord = 3;
localparam int unsigned ReleaseAheadWord = 4 * CellWords + 6;
localparam int unsigned ReleaseTrials = 3;

// Read kinds set up right behind the release write
localparam int ReleaseDataCached = 0;
localparam int ReleaseDataFresh = 1;
localparam int ReleaseDataJump = 2;
localparam int ReleaseLenFresh = 3;
localparam int ReleaseInfoFresh = 4;
localparam int ReleaseLenCached = 5;
localparam int ReleaseRecord = 6;
localparam int ReleaseDescKinds = (1 << ReleaseLenFresh) | (1 << ReleaseInfoFresh) |
    (1 << ReleaseLenCached) | (1 << ReleaseRecord);

// Trailer word 1 of every primary, and the setup cycle of every access
logic [31:0] release_trailer_status[bit [31:0]];
bit release_out_open[NumDests];
bit release_out_copy[NumDests];
bit [31:0] release_out_id[NumDests];
longint release_setup_cycle;

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (release_out_open[d]) release_out_open[d] = 1'b0;
  end else begin
    if (psel && !penable) release_setup_cycle = cycle;
    for (int d = 0; d < NumDests; d++) begin
      if (evt_tvalid[d] && evt_tready[d]) begin
        if (!release_out_open[d]) begin
          release_out_id[d]   = evt_tdata[d][63:32];
          release_out_copy[d] = evt_tdata[d][4];
          release_out_open[d] = 1'b1;
        end
        if (evt_tlast[d]) begin
          if (!release_out_copy[d]) release_trailer_status[release_out_id[d]] = evt_tdata[d][63:32];
          release_out_open[d] = 1'b0;
        end
      end
    end
  end
end

// Issue a write and then a read whose setup phase follows the write's access phase
task automatic release_write_then_read(input logic [ApbAddrW-1:0] write_addr,
                                       input logic [31:0] write_data,
                                       input logic [ApbAddrW-1:0] read_addr, output bit write_err,
                                       output logic [31:0] read_data, output bit read_err);
  longint write_end;
  longint read_setup;
  apb_lock();
  apb_chain_write = 1'b0;
  apb_chain_addr = read_addr;
  apb_chain_data = '0;
  apb_chain = 1'b1;
  apb_request_write = 1'b1;
  apb_request_addr = write_addr;
  apb_request_data = write_data;
  apb_request_strb = 4'hF;
  apb_request_start = cycle + 1;
  apb_done = 1'b0;
  apb_request = 1'b1;
  while (!apb_done) @(posedge clk);
  write_err  = apb_chain_first_err || apb_aborted;
  write_end  = apb_chain_first_cycle;
  read_setup = release_setup_cycle;
  read_data  = apb_result_data;
  read_err   = apb_result_err || apb_aborted;
  apb_locked = 1'b0;

  // Check the stimulus itself
  if (read_setup != write_end + 1) begin
    tb_fail($sformatf(
            "read of 0x%03h set up at %0d, the write access phase ended at %0d",
            read_addr,
            read_setup,
            write_end
            ));
  end
  note($sformatf(
       "write 0x%08h to 0x%03h in cycle %0d, read of 0x%03h set up in cycle %0d: 0x%08h, PSLVERR %0b",
       write_data,
       write_addr,
       write_end,
       read_addr,
       read_setup,
       read_data,
       read_err
       ));
endtask

function automatic string release_kind_name(int kind);
  case (kind)
    ReleaseDataCached: return "SPY_DATA of a word read before";
    ReleaseDataFresh: return "SPY_DATA with no read before";
    ReleaseDataJump: return "SPY_DATA behind the chain place";
    ReleaseLenFresh: return "SPY_FRAG_LEN with no read before";
    ReleaseInfoFresh: return "SPY_FRAG_INFO with no read before";
    ReleaseLenCached: return "SPY_FRAG_LEN read before";
    default: return "record registers";
  endcase
endfunction

// Freeze one event, prepare the spy's place, then release with a read right behind
task automatic release_trial(int kind, bit [31:0] target);
  logic [31:0] value;
  logic [31:0] len_word;
  logic [31:0] record[3];
  logic [ApbAddrW-1:0] read_addr;
  bit frozen;
  bit err;
  bit write_err;
  int port;
  int model_len;
  int model_info;
  int model_value;
  int fault;
  port = rng.range(0, int'(NumPorts) - 1);
  note($sformatf(
       "event 0x%08h, port %0d: %s after the release", target, port, release_kind_name(kind)));

  // Freeze the target and let its primary leave
  spy_arm(0, target);
  for (int p = 0; p < int'(NumPorts); p++) begin
    void'(plan_fragment(p, target, 0, 300, p == port ? int'(ReleaseFragWords) : 20));
  end
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  spy_clear_irq();
  spy_wait_emitted(target);
  reg_read(RegSpyEventId, record[0]);
  reg_read(RegSpyEventInfo, record[1]);
  reg_read(RegSpyPorts, record[2]);
  if (record[0] != target)
    tb_fail($sformatf("SPY_EVENT_ID reads 0x%08h, armed for 0x%08h", record[0], target));

  // Check the descriptor against the model, unless the kind reads nothing before
  spy_write(RegSpySelect, port);
  if (kind == ReleaseDataCached || kind == ReleaseDataJump || kind == ReleaseLenCached) begin
    spy_read(RegSpyFragLen, len_word, err);
    void'(evb_model_spy_frag(int'(target), port, model_len, model_info));
    if (err || len_word != 32'(model_len))
      tb_fail($sformatf(
              "SPY_FRAG_LEN of port %0d reads 0x%08h, PSLVERR %0b, model 0x%08h",
              port,
              len_word,
              err,
              model_len
              ));
  end

  // Leave the spy's place as the kind needs
  case (kind)
    ReleaseDataCached: begin
      spy_write(RegSpyWord, ReleaseWord);
      spy_read(RegSpyData, value, err);
      void'(evb_model_spy_word(int'(target), port, ReleaseWord, model_value, fault));
      if (err || value != 32'(model_value))
        tb_fail($sformatf(
                "word %0d of port %0d reads 0x%08h, PSLVERR %0b, model 0x%08h",
                ReleaseWord,
                port,
                value,
                err,
                model_value
                ));
      spy_write(RegSpyWord, ReleaseWord);
    end
    ReleaseDataJump: begin
      spy_write(RegSpyWord, ReleaseAheadWord);
      spy_read(RegSpyData, value, err);
      void'(evb_model_spy_word(int'(target), port, ReleaseAheadWord, model_value, fault));
      if (err || value != 32'(model_value))
        tb_fail($sformatf(
                "word %0d of port %0d reads 0x%08h, PSLVERR %0b, model 0x%08h",
                ReleaseAheadWord,
                port,
                value,
                err,
                model_value
                ));
      spy_write(RegSpyWord, ReleaseWord);
    end
    default: spy_write(RegSpyWord, ReleaseWord);
  endcase

  // Release with the read set up in the next cycle
  case (kind)
    ReleaseDataCached, ReleaseDataFresh, ReleaseDataJump: read_addr = RegSpyData;
    ReleaseLenFresh, ReleaseLenCached: read_addr = RegSpyFragLen;
    ReleaseInfoFresh: read_addr = RegSpyFragInfo;
    default: read_addr = RegSpyEventId;
  endcase
  release_write_then_read(RegSpyCtrl, 32'h1 << SpyCtrlRelease, read_addr, write_err, value, err);
  if (write_err) tb_fail("release write ended with PSLVERR");

  // Judge the read on FROZEN after the release
  if (kind == ReleaseRecord) begin
    if (err || value != record[0])
      tb_fail($sformatf(
              "SPY_EVENT_ID right after the release reads 0x%08h, PSLVERR %0b, record 0x%08h",
              value,
              err,
              record[0]
              ));
  end else if (!err || value != 0) begin
    tb_fail($sformatf(
            "%s set up right after the release ends with PSLVERR %0b and reads 0x%08h, expected PSLVERR and zero",
            release_kind_name(
                kind
            ),
            err,
            value
            ));
  end

  // Check that the freeze has ended, SPY_WORD stays and the record is kept
  spy_expect_status(32'h1 << SpyStatusFrozen, 32'h0, "after the release");
  mon_expect(RegSpyWord, ReleaseWord, "SPY_WORD after the release");
  reg_read(RegSpyEventId, value);
  if (value != record[0]) tb_fail($sformatf("SPY_EVENT_ID 0x%08h after the release", value));
  reg_read(RegSpyEventInfo, value);
  if (value != record[1]) tb_fail($sformatf("SPY_EVENT_INFO 0x%08h after the release", value));
  reg_read(RegSpyPorts, value);
  if (value != record[2]) tb_fail($sformatf("SPY_PORTS 0x%08h after the release", value));
  spy_read(RegSpyData, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_DATA after the release reads 0x%08h, PSLVERR %0b", value, err));
  spy_wait_uncharged();
endtask

// Release writes with spy reads set up right behind them, one bit of kinds per read kind
task automatic test_spy_release_read(int kinds);
  bit [31:0] target;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, int'(ReleaseFragWords / CellWords));
  spy_idle_classes(1);
  target = 32'd700;
  for (int t = 0; t < int'(ReleaseTrials); t++) begin
    for (int kind = 0; kind <= ReleaseRecord; kind++) begin
      if (!kinds[kind]) continue;
      release_trial(kind, target);
      target++;
    end
  end
  spy_finish();
endtask

// Record of a frozen event with one flagged fragment against its trailer
task automatic test_spy_info_error(fault_e fault);
  tb_spy_capture cap;
  bit [31:0] target;
  bit frozen;
  int bad_port;
  logic [4:0] status;
  logic [4:0] trailer;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  target = 32'd800;
  for (int round = 0; round < 4; round++) begin
    // Flag one fragment in every round but the first
    bad_port = round == 0 ? -1 : rng.range(0, int'(NumPorts) - 1);
    note($sformatf("event 0x%08h, %s on port %0d", target, fault.name(), bad_port));
    spy_arm(0, target);
    for (int p = 0; p < int'(NumPorts); p++) begin
      void'(plan_fragment(p, target, 0, 500, rng.range(12, 40), -1,
                          p == bad_port ? fault : FaultNone));
    end
    spy_wait_frozen(1'b0, frozen);
    if (!frozen) end_test("no event frozen");
    spy_clear_irq();
    cap = new();
    spy_capture_event(cap, 1'b0);
    spy_wait_emitted(target);

    // Compare the status bits with the trailer as sent
    status  = cap.info[28:24];
    trailer = release_trailer_status[target][4:0];
    note($sformatf(
         "SPY_EVENT_INFO 0x%08h, trailer word 1 0x%08h", cap.info, release_trailer_status[target]));
    if (trailer[1] != (bad_port >= 0))
      tb_fail($sformatf(
              "trailer fragment_error %0b with %0s on port %0d", trailer[1], fault.name(), bad_port
              ));
    if (status != {trailer[4:1], 1'b0})
      tb_fail($sformatf(
              "SPY_EVENT_INFO status bits 0x%02h, trailer word 1 bits 4:0 0x%02h", status, trailer
              ));
    spy_compare(cap, 0, target, spy_max_event[0]);
    spy_release(cap);
    spy_wait_uncharged();
    target++;
  end
  spy_finish();
endtask
