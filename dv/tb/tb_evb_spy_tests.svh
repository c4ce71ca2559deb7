// Spy tests

localparam int unsigned SpyShare = 8;
localparam int unsigned SpySmallShare = 4;
localparam longint SpyFreezeBound = 200_000;
localparam longint SpyChargeBound = 20_000;
localparam int unsigned SpyPolls = 8;
localparam int unsigned SpyPortSlots = 16;

// Ends of every primary and copy at the outputs
longint spy_primary_first[bit [31:0]];
longint spy_primary_last[bit [31:0]];
longint spy_copy_last[bit [31:0]];
bit spy_out_open[NumDests];
bit spy_out_copy[NumDests];
bit [31:0] spy_out_id[NumDests];

// Cycles with every output sending, counted while the window is open
bit spy_busy_window = 1'b0;
longint spy_busy_cycles;
longint spy_window_cycles;

// Settings the tests check against
int spy_mode_now = 0;
int spy_max_event[NumClasses];
logic [31:0] spy_class_ports[NumClasses];
bit spy_feed = 1'b0;
bit spy_feeding = 1'b0;

always @(posedge clk) begin
  bit [31:0] event_id;
  if (!rst_n) begin
    foreach (spy_out_open[d]) spy_out_open[d] = 1'b0;
  end else begin
    for (int d = 0; d < NumDests; d++) begin
      if (evt_tvalid[d] && evt_tready[d]) begin
        if (!spy_out_open[d]) begin
          spy_out_id[d]   = evt_tdata[d][63:32];
          spy_out_copy[d] = evt_tdata[d][4];
          if (!spy_out_copy[d]) spy_primary_first[spy_out_id[d]] = cycle;
          spy_out_open[d] = 1'b1;
        end
        if (evt_tlast[d]) begin
          event_id = spy_out_id[d];
          if (spy_out_copy[d]) spy_copy_last[event_id] = cycle;
          else spy_primary_last[event_id] = cycle;
          spy_out_open[d] = 1'b0;
        end
      end
    end
    if (spy_busy_window) begin
      spy_window_cycles++;
      if ((evt_tvalid & evt_tready) == '1) spy_busy_cycles++;
    end
  end
end

// Class setup, with the charge of a freeze kept for the checks
task automatic spy_class(int cls, bit lossless, bit id_ordered, int policy, logic [31:0] ports,
                         int frag_max, int reserved = 0);
  set_class(cls, class_ctrl(lossless, id_ordered, policy, 1'b1), ports, TimeoutReset, frag_max,
            reserved);
  spy_class_ports[cls] = ports & AllPorts;
  spy_max_event[cls]   = frag_max * $countones(ports & AllPorts);
endtask

task automatic spy_idle_classes(int first);
  for (int c = first; c < NumClasses; c++) begin
    set_class(c, class_ctrl(1, 0, PolicyModulo, 1), 32'h0, TimeoutReset);
    spy_class_ports[c] = '0;
    spy_max_event[c]   = 0;
  end
endtask

// Register port
task automatic spy_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data, output bit err);
  apb_access(1'b0, addr, '0, 4'h0, data, err);
endtask

task automatic spy_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
  bit err;
  reg_write(addr, data, err);
  if (err)
    tb_fail($sformatf("write of 0x%08h to spy register 0x%03h ended with PSLVERR", data, addr));
endtask

task automatic spy_ctrl(bit arm, bit disarm, bit unfreeze, int mode);
  logic [31:0] value;
  value = (32'(arm) << SpyCtrlArm) | (32'(disarm) << SpyCtrlDisarm) |
      (32'(unfreeze) << SpyCtrlRelease) | (32'(mode) << SpyCtrlModeLow);
  spy_write(RegSpyCtrl, value);
  spy_mode_now = mode;
endtask

task automatic spy_arm(int mode, logic [31:0] match);
  spy_write(RegSpyMatch, match);
  spy_ctrl(1'b1, 1'b0, 1'b0, mode);
endtask

task automatic spy_disarm();
  spy_ctrl(1'b0, 1'b1, 1'b0, spy_mode_now);
endtask

// Issue a write whose access phase ends at a given cycle, if it is still ahead
task automatic spy_write_at(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                            input longint done_at, output bit err, output longint done_cycle);
  apb_lock();
  apb_request_write = 1'b1;
  apb_request_addr = addr;
  apb_request_data = data;
  apb_request_strb = 4'hF;
  apb_request_start = done_at - 2;
  apb_done = 1'b0;
  apb_request = 1'b1;
  while (!apb_done) @(posedge clk);
  err = apb_result_err || apb_aborted;
  done_cycle = apb_done_cycle;
  apb_locked = 1'b0;
endtask

// Wait for FROZEN, by polling or by the interrupt of cause 7
task automatic spy_wait_frozen(bit use_irq, output bit frozen);
  logic [31:0] status;
  longint start;
  frozen = 1'b0;
  start = cycle;
  wait_active = 1'b1;
  while (cycle - start < SpyFreezeBound) begin
    if (use_irq) begin
      if (irq) begin
        reg_read(RegSpyStatus, status);
        if (!status[SpyStatusFrozen]) begin
          tb_fail($sformatf(
                  "irq_o is high with only SPY_FROZEN enabled, but FROZEN is clear (0x%02h)", status
                  ));
        end
        frozen = 1'b1;
        break;
      end
      @(posedge clk);
    end else begin
      reg_read(RegSpyStatus, status);
      if (status[SpyStatusFrozen]) begin
        frozen = 1'b1;
        break;
      end
      wait_cycles(SpyPolls);
    end
  end
  wait_active = 1'b0;
  if (!frozen) tb_fail($sformatf("no event frozen within %0d cycles", SpyFreezeBound));
  else note($sformatf("FROZEN seen %0d cycles after the wait began", cycle - start));
endtask

// Check the interrupt cause of a freeze and clear it
task automatic spy_clear_irq();
  logic [31:0] value;
  reg_read(RegIrqStatus, value);
  if (!value[IrqSpyFrozen])
    tb_fail($sformatf("IRQ_STATUS reads 0x%02h with an event frozen", value));
  spy_write(RegIrqStatus, 32'h1 << IrqSpyFrozen);
  reg_read(RegIrqStatus, value);
  if (value[IrqSpyFrozen]) tb_fail("SPY_FROZEN cause still set after its clear");
endtask

task automatic spy_wait_emitted(bit [31:0] event_id);
  wait_active = 1'b1;
  while (!emitted.exists(event_id)) @(posedge clk);
  wait_active = 1'b0;
endtask

task automatic spy_expect_status(logic [31:0] mask, logic [31:0] expected, string when);
  logic [31:0] status;
  reg_read(RegSpyStatus, status);
  if ((status & mask) != expected) begin
    tb_fail($sformatf(
            "SPY_STATUS reads 0x%02h %s, expected 0x%02h under mask 0x%02h",
            status,
            when,
            expected,
            mask
            ));
  end
endtask

// Read one payload word and keep it, checking a word read before against its first read
task automatic spy_read_word(tb_spy_capture cap, int port, int word, output logic [31:0] value,
                             output bit err);
  int key;
  spy_read(RegSpyData, value, err);
  cap.reads++;
  if (err && value != 0)
    tb_fail($sformatf("SPY_DATA of port %0d word %0d reads 0x%08h with PSLVERR", port, word, value
            ));
  key = tb_spy_capture::key(port, word);
  if (cap.value.exists(key)) begin
    if (cap.value[key] != value || cap.error[key] != err) begin
      tb_fail($sformatf(
              "port %0d word %0d read again as 0x%08h error %0b, first 0x%08h error %0b",
              port,
              word,
              value,
              err,
              cap.value[key],
              cap.error[key]
              ));
    end
  end else begin
    cap.value[key] = value;
    cap.error[key] = err;
  end
endtask

// Read a run of words by the auto-increment, and check SPY_WORD after it
task automatic spy_read_run(tb_spy_capture cap, int port, int first, int run, int stored);
  logic [31:0] value;
  logic [31:0] position;
  bit err;
  int taken;
  taken = 0;
  for (int k = 0; k < run && first + k < stored; k++) begin
    spy_read_word(cap, port, first + k, value, err);
    if (err) break;
    taken++;
  end
  reg_read(RegSpyWord, position);
  if (int'(position) != first + taken) begin
    tb_fail($sformatf(
            "SPY_WORD reads %0d after %0d good reads from word %0d", position, taken, first));
  end
endtask

// Read every stored word of the selected port in order, with jumps away and back
task automatic spy_read_fragment(tb_spy_capture cap, int port, int stored, bit jumps);
  logic [31:0] value;
  logic [31:0] position;
  bit err;
  int next;
  int target;
  spy_write(RegSpyWord, 0);
  next = 0;
  while (next < stored) begin
    if (jumps && stored > 1 && rng.chance(3)) begin
      target = rng.range(0, stored - 1);
      spy_write(RegSpyWord, target);
      spy_read_run(cap, port, target, rng.range(1, 24), stored);
      spy_write(RegSpyWord, next);
    end
    spy_read_word(cap, port, next, value, err);
    if (err) begin
      reg_read(RegSpyWord, position);
      if (int'(position) != next)
        tb_fail($sformatf("SPY_WORD moved to %0d by a failed read of word %0d", position, next));
      spy_write(RegSpyWord, next + 1);
    end
    next++;
  end

  // One word past the stored words
  spy_read_word(cap, port, stored, value, err);
  if (!err)
    tb_fail($sformatf(
            "SPY_DATA of port %0d word %0d, past %0d stored words, took no PSLVERR",
            port,
            stored,
            stored
            ));
  reg_read(RegSpyWord, position);
  if (int'(position) != stored)
    tb_fail($sformatf(
            "SPY_WORD reads %0d after a read past the stored words, expected %0d", position, stored
            ));
endtask

// Read the record, and the descriptor and every word of each port
task automatic spy_capture_event(tb_spy_capture cap, bit jumps);
  bit err;
  int stored;
  reg_read(RegSpyStatus, cap.status);
  if (!cap.status[SpyStatusFrozen]) tb_fail("capture started with no event frozen");
  reg_read(RegSpyEventId, cap.event_id);
  reg_read(RegSpyEventInfo, cap.info);
  reg_read(RegSpyPorts, cap.ports);
  reg_read(RegSpyCharged, cap.charged);
  for (int p = 0; p < int'(SpyPortSlots); p++) begin
    spy_write(RegSpySelect, p);
    spy_read(RegSpyFragLen, cap.frag_len[p], err);
    if (err) tb_fail($sformatf("SPY_FRAG_LEN of port %0d ended with PSLVERR while frozen", p));
    spy_read(RegSpyFragInfo, cap.frag_info[p], err);
    if (err) tb_fail($sformatf("SPY_FRAG_INFO of port %0d ended with PSLVERR while frozen", p));
    stored = int'(cap.frag_len[p][28:16]);
    spy_read_fragment(cap, p, stored, jumps);
  end
  reg_read(RegSpyStatus, cap.status);
  note($sformatf("event 0x%08h captured: ports %08h, %0d reads", cap.event_id, cap.ports, cap.reads
       ));
endtask

// Compare a capture with the model, and with what the outputs showed
task automatic spy_compare(tb_spy_capture cap, int mode, logic [31:0] match, int charge);
  bit [31:0] event_id;
  int info;
  int ports;
  int len_word;
  int info_word;
  int value;
  int fault;
  int known;
  int stored;
  int key;
  int compared;
  bit data_error;
  bit link_error;
  event_id = cap.event_id;

  // The match, by the model and by the arming
  if (evb_model_spy_match(mode, int'(match), int'(event_id)) == 0) begin
    tb_fail($sformatf(
            "event 0x%08h is not a legal match of mode %0d and SPY_MATCH 0x%08h: %s",
            event_id,
            mode,
            match,
            evb_model_message()
            ));
  end
  case (mode)
    0:
    if (event_id != match) tb_fail($sformatf("frozen 0x%08h, armed for 0x%08h", event_id, match));
    1:
    if (cap.info[17:16] != match[1:0])
      tb_fail($sformatf(
              "frozen event of class %0d, armed for class %0d", cap.info[17:16], match[1:0]));
    2:
    if (cap.info[21:20] != match[1:0])
      tb_fail($sformatf("frozen event of dest %0d, armed for dest %0d", cap.info[21:20], match[1:0]
              ));
    default: ;
  endcase

  // The record against the event that left
  if (!emitted.exists(event_id)) begin
    tb_fail($sformatf("frozen event 0x%08h was not sent", event_id));
  end else begin
    if (emitted[event_id] != 1)
      tb_fail($sformatf("frozen event 0x%08h was sent %0d times", event_id, emitted[event_id]));
    if (int'(cap.info[21:20]) != emitted_dest[event_id])
      tb_fail($sformatf(
              "SPY_EVENT_INFO names dest %0d, event 0x%08h left on %0d",
              cap.info[21:20],
              event_id,
              emitted_dest[event_id]
              ));
    if (cap.ports[15:0] != emitted_received[event_id])
      tb_fail($sformatf(
              "SPY_PORTS received 0x%04h, event 0x%08h left with 0x%04h",
              cap.ports[15:0],
              event_id,
              emitted_received[event_id]
              ));
  end
  if (cap.info[24]) tb_fail("SPY_EVENT_INFO has data_error set");
  if (charge >= 0 && int'(cap.charged) != charge)
    tb_fail($sformatf(
            "SPY_CHARGED reads %0d while frozen, the class charge is %0d", cap.charged, charge));

  // The record against the model
  if (evb_model_spy_event(int'(event_id), info, ports) == 0) begin
    tb_fail($sformatf("model has no event 0x%08h: %s", event_id, evb_model_message()));
    return;
  end
  if ((cap.info & ~32'h0030_0000) != (32'(info) & ~32'h0030_0000))
    tb_fail($sformatf("SPY_EVENT_INFO reads 0x%08h, model expects 0x%08h", cap.info, info));
  if (cap.ports != 32'(ports))
    tb_fail($sformatf("SPY_PORTS reads 0x%08h, model expects 0x%08h", cap.ports, ports));

  // Descriptors and words
  compared   = 0;
  data_error = 1'b0;
  link_error = 1'b0;
  for (int p = 0; p < int'(SpyPortSlots); p++) begin
    known = evb_model_spy_frag(int'(event_id), p, len_word, info_word);
    if (cap.frag_len[p] != 32'(len_word) || cap.frag_info[p] != 32'(info_word)) begin
      tb_fail($sformatf(
              "port %0d descriptor 0x%08h 0x%08h, model expects 0x%08h 0x%08h",
              p,
              cap.frag_len[p],
              cap.frag_info[p],
              len_word,
              info_word
              ));
    end
    if (!cap.ports[p] && (cap.frag_len[p] != 0 || cap.frag_info[p] != 0))
      tb_fail($sformatf("port %0d has no fragment but its descriptor is not zero", p));
    stored = int'(cap.frag_len[p][28:16]);
    for (int w = 0; w <= stored; w++) begin
      key = tb_spy_capture::key(p, w);
      if (!cap.value.exists(key)) continue;
      compared++;
      known = evb_model_spy_word(int'(event_id), p, w, value, fault);
      if (known == 0) begin
        if (!cap.error[key])
          tb_fail($sformatf(
                  "port %0d word %0d read 0x%08h, the model has no such word", p, w, cap.value[key]
                  ));
      end else if (fault == 2) begin
        link_error = 1'b1;
        if (!cap.error[key])
          tb_fail($sformatf(
                  "port %0d word %0d behind a broken link read 0x%08h without PSLVERR",
                  p,
                  w,
                  cap.value[key]
                  ));
      end else begin
        if (fault == 1) data_error = 1'b1;
        if (cap.error[key]) tb_fail($sformatf("port %0d word %0d ended with PSLVERR", p, w));
        else if (cap.value[key] != 32'(value))
          tb_fail(
              $sformatf(
              "port %0d word %0d reads 0x%08h, model expects 0x%08h", p, w, cap.value[key], value));
      end
    end
  end
  if (cap.status[SpyStatusDataError] != data_error || cap.status[SpyStatusLinkError] != link_error ||
      cap.status[SpyStatusTimeout]) begin
    tb_fail($sformatf(
            "SPY_STATUS reads 0x%02h after the reads, data error %0b and link error %0b expected",
            cap.status,
            data_error,
            link_error
            ));
  end
  note($sformatf(
       "event 0x%08h: record, %0d descriptors and %0d word reads match the model",
       event_id,
       SpyPortSlots,
       compared
       ));
endtask

// Release, then check that the freeze has ended and the record stays
task automatic spy_release(tb_spy_capture cap);
  logic [31:0] value;
  bit err;
  spy_ctrl(1'b0, 1'b0, 1'b1, spy_mode_now);
  spy_expect_status(32'h1 << SpyStatusFrozen, 32'h0, "after the release");
  spy_read(RegSpyData, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_DATA after the release reads 0x%08h, PSLVERR %0b", value, err));
  if (cap != null) begin
    reg_read(RegSpyEventId, value);
    if (value != cap.event_id)
      tb_fail(
          $sformatf(
          "SPY_EVENT_ID reads 0x%08h after the release, the record was 0x%08h", value, cap.event_id
          ));
  end
endtask

// Wait for the charge to return once the send and the release are both done
task automatic spy_wait_uncharged();
  logic [31:0] value;
  longint start;
  start = cycle;
  forever begin
    reg_read(RegSpyCharged, value);
    if (value == 0) break;
    if (cycle - start > SpyChargeBound) begin
      tb_fail($sformatf(
              "SPY_CHARGED still reads %0d %0d cycles after the release", value, SpyChargeBound));
      break;
    end
    wait_cycles(16);
  end
  note($sformatf("SPY_CHARGED back to zero %0d cycles after the release", cycle - start));
endtask

// Drain, and require every cell back with no leak
task automatic spy_finish(longint misses = 0);
  note("waiting for the drain, then checking cells, charge and leaks");
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS");
  mon_expect(RegSpyCharged, 0, "SPY_CHARGED");
  mon_expect(AddrLeakedCells, 0, "LEAKED_CELLS", 1'b1);
  mon_expect(MonAddrDoubleFrees, 0, "DOUBLE_FREES", 1'b1);
  if (misses >= 0) mon_expect(SpyMissesStatistic, misses, "SPY_MISSES", 1'b1);
endtask

function automatic logic [31:0] spy_random_ports(int least);
  logic [31:0] ports;
  do ports = rng.next() & AllPorts; while ($countones(ports) < least);
  return ports;
endfunction

// Freeze, read, check and release one event, armed before its traffic
task automatic spy_round(int mode, logic [31:0] match, bit use_irq, bit jumps);
  tb_spy_capture cap;
  bit frozen;
  spy_wait_frozen(use_irq, frozen);
  if (!frozen) end_test("no event frozen");
  spy_clear_irq();
  spy_expect_status(32'h1 << SpyStatusArmed, 32'h0, "after the freeze");
  cap = new();
  spy_capture_event(cap, jumps);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, mode, match, spy_max_event[cap.info[17:16]]);
  spy_release(cap);
  spy_wait_uncharged();
endtask

// Random traffic on three classes with the spy armed by ID, class or destination
task automatic test_spy_random(int mode);
  localparam int Events = 40;
  int rounds;
  int classes[$];
  int candidates[$];
  bit [31:0] base;
  logic [31:0] match;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  note($sformatf("%0d rounds of %0d events, spy armed in mode %0d", rounds, Events, mode));
  cfg_write(AddrIrqEnable, 32'h1 << IrqSpyFrozen);
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpyShare);
  spy_class(1, 1, 1, PolicyLeastLoaded, spy_random_ports(2), SpyShare);
  spy_class(2, 0, 0, PolicyHint, spy_random_ports(1), SpyShare);
  spy_idle_classes(3);
  foreach (ready_percent[d]) ready_percent[d] = rng.range(50, 100);
  note($sformatf(
       "class ports %04h %04h %04h, ready %0d%% %0d%% %0d%% %0d%%",
       spy_class_ports[0],
       spy_class_ports[1],
       spy_class_ports[2],
       ready_percent[0],
       ready_percent[1],
       ready_percent[2],
       ready_percent[3]
       ));
  plan_gap_max = 20;
  plan_bubble = 5;
  base = 32'd100;
  for (int r = 0; r < rounds; r++) begin
    classes.delete();
    candidates.delete();
    for (int e = 0; e < Events; e++) begin
      classes.push_back(rng.range(0, 2));
      if (classes[e] != 2 && e >= Events / 4) candidates.push_back(e);
    end
    case (mode)
      0: match = base + 32'(candidates[rng.range(0, candidates.size()-1)]);
      1: match = 32'(rng.range(0, 2));
      default: match = 32'(rng.range(0, int'(NumDests) - 1));
    endcase
    note($sformatf("round %0d: events 0x%08h on, SPY_MATCH 0x%08h", r, base, match));
    spy_arm(mode, match);
    for (int e = 0; e < Events; e++) begin
      plan_event(base + 32'(e), classes[e], spy_class_ports[classes[e]], 0,
                 int'(SpyShare * CellWords), random_bcid());
    end
    spy_round(mode, match, r % 2 == 0, 1'b1);
    wait_links_idle();
    base += Events;
  end
  spy_finish();
  plan_gap_max = 0;
  plan_bubble  = 0;
endtask

// An event closed and waiting behind a stalled output, armed for afterwards
task automatic test_spy_queued();
  localparam int Fillers = MonTakenAhead + 2;
  tb_spy_capture cap;
  int stalled;
  bit frozen;
  bit [31:0] next_id;
  bit [31:0] target;
  stalled = rng.range(0, int'(NumDests) - 1);
  note($sformatf("dest %0d stalled, %0d events ahead of the target on it", stalled, Fillers));
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  stall_from[stalled] = cycle;
  stall_until[stalled] = MonForever;
  next_id = 32'd200;
  for (int e = 0; e <= Fillers; e++) begin
    while (int'(next_id % NumDests) != stalled) begin
      plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
      next_id++;
    end
    plan_event(next_id, 0, AllPorts, 0, int'(SpySmallShare * CellWords), random_bcid());
    target = next_id;
    next_id++;
  end

  // Arm once every fragment is in and the target has surely closed
  wait_links_idle();
  wait_cycles(300);
  if (emitted.exists(target)) tb_fail($sformatf("target 0x%08h left a stalled output", target));
  note($sformatf("arming for 0x%08h, closed and queued", target));
  spy_arm(0, target);
  spy_expect_status(32'h3, 32'h1, "armed with the target queued");
  stall_until[stalled] = cycle;
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b1);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 0, target, spy_max_event[0]);
  spy_release(cap);
  spy_wait_uncharged();
  spy_finish();
endtask

// Long events keep the four outputs busy while the spy reads a long fragment
task automatic test_spy_busy_outputs();
  localparam int BigCells = FullBuild ? 256 : 64;
  localparam int LongCells = FullBuild ? 32 : 16;
  localparam int DeepCell = BigCells - 5;
  tb_spy_capture cap;
  bit frozen;
  bit err;
  bit [31:0] target;
  bit [31:0] next_id;
  logic [31:0] value;
  int big_words;
  int budget;
  int planned;
  int length;
  int deep;
  int cell_reads;
  longint cell_cycles;
  longint word_cycles;
  longint longest;
  real jump_busy;
  real busy;
  big_words = BigCells * int'(CellWords);
  target = 32'd7;
  note($sformatf(
       "one fragment of %0d words on port 0, events of up to %0d cells per port on every port",
       big_words,
       LongCells
       ));
  spy_class(0, 1, 0, PolicyModulo, 32'h1, BigCells);
  spy_class(1, 1, 0, PolicyModulo, AllPorts, LongCells);
  spy_idle_classes(2);

  // Freeze the long fragment first, while the buffer is empty
  spy_arm(0, target);
  void'(plan_fragment(0, target, 0, random_bcid(), big_words));
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  spy_wait_emitted(target);

  // Store long events behind stalled outputs, within the shared room of class 1
  plan_stall_outputs();
  budget  = int'(NumCells) * 35 / 100;
  planned = 0;
  next_id = 32'd100;
  while (planned < budget) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      length = rng.range(LongCells * int'(CellWords) / 2, LongCells * int'(CellWords));
      void'(plan_fragment(p, next_id, 1, 40, length));
      planned += (length + int'(CellWords) - 1) / int'(CellWords);
    end
    next_id++;
  end
  wait_links_idle();
  wait_cycles(200);
  note($sformatf(
       "%0d events of about %0d cells stored, releasing the outputs", next_id - 100, planned));

  // Keep the ports supplied while the spy reads
  spy_feed = 1'b1;
  fork
    begin
      spy_feeding = 1'b1;
      while (spy_feed) begin
        if (links[0].frags.size() < 2) begin
          for (int p = 0; p < int'(NumPorts); p++) begin
            void'(plan_fragment(
                p,
                next_id,
                1,
                41,
                rng.range(
                    LongCells * int'(CellWords) / 2, LongCells * int'(CellWords))
            ));
          end
          next_id++;
        end
        @(posedge clk);
      end
      spy_feeding = 1'b0;
    end
  join_none
  plan_release_outputs();
  wait_cycles(4);
  cap = new();
  spy_busy_cycles = 0;
  spy_window_cycles = 0;
  spy_busy_window = 1'b1;

  // Deep jumps: forward to the end, back to the last cells of chain 3, and back to the start
  spy_write(RegSpySelect, 0);
  spy_read(RegSpyFragLen, cap.frag_len[0], err);
  if (err) tb_fail("SPY_FRAG_LEN ended with PSLVERR");
  spy_read(RegSpyFragInfo, cap.frag_info[0], err);
  if (err) tb_fail("SPY_FRAG_INFO ended with PSLVERR");
  longest = 0;
  spy_write(RegSpyWord, big_words - 1);
  spy_read_word(cap, 0, big_words - 1, value, err);
  note($sformatf(
       "forward jump to word %0d: %0d access cycles", big_words - 1, apb_last_access_cycles));
  longest = apb_last_access_cycles;
  spy_write(RegSpyWord, DeepCell * int'(CellWords));
  spy_read_word(cap, 0, DeepCell * int'(CellWords), value, err);
  deep = apb_last_access_cycles;
  note($sformatf("backward jump to cell %0d: %0d access cycles", DeepCell, deep));
  if (deep > longest) longest = deep;
  spy_write(RegSpyWord, big_words - 1);
  spy_read_word(cap, 0, big_words - 1, value, err);
  spy_write(RegSpyWord, 0);
  spy_read_word(cap, 0, 0, value, err);
  note($sformatf(
       "backward jump from the end to the start: %0d access cycles", apb_last_access_cycles));
  if (apb_last_access_cycles > longest) longest = apb_last_access_cycles;
  jump_busy   = spy_window_cycles > 0 ? real'(spy_busy_cycles) / real'(spy_window_cycles) : 0.0;

  // The whole fragment in order
  cell_reads  = 0;
  cell_cycles = 0;
  word_cycles = 0;
  spy_write(RegSpyWord, 0);
  for (int w = 0; w < big_words; w++) begin
    spy_read_word(cap, 0, w, value, err);
    word_cycles += apb_last_access_cycles;
    if (w % int'(CellWords) == 0) begin
      cell_reads++;
      cell_cycles += apb_last_access_cycles;
    end
    if (apb_last_access_cycles > longest) longest = apb_last_access_cycles;
    if (err) begin
      tb_fail($sformatf("word %0d of the long fragment ended with PSLVERR", w));
      spy_write(RegSpyWord, w + 1);
    end
  end
  spy_busy_window = 1'b0;
  busy = spy_window_cycles > 0 ? real'(spy_busy_cycles) / real'(spy_window_cycles) : 0.0;
  spy_feed = 1'b0;
  while (spy_feeding) @(posedge clk);

  // Figures of the reads
  $display("FIGURE spy_busy_longest_access_cycles %0d target<=%0d %s", longest, SpyWaitLimit,
           longest <= SpyWaitLimit ? "PASS" : "FAIL");
  $display("FIGURE spy_busy_deep_jump_cycles %0d info", deep);
  $display("FIGURE spy_busy_cell_read_average_cycles %0.2f info",
           real'(cell_cycles) / real'(cell_reads));
  $display("FIGURE spy_busy_word_read_average_cycles %0.2f info",
           real'(word_cycles) / real'(big_words));
  $display("FIGURE spy_busy_outputs_all_sending_jumps %0.3f info", jump_busy);
  $display("FIGURE spy_busy_outputs_all_sending %0.3f info", busy);
  if (jump_busy == 0.0) tb_fail("the four outputs never sent together during the deep jumps");

  // The rest of the record and descriptors
  reg_read(RegSpyStatus, cap.status);
  reg_read(RegSpyEventId, cap.event_id);
  reg_read(RegSpyEventInfo, cap.info);
  reg_read(RegSpyPorts, cap.ports);
  reg_read(RegSpyCharged, cap.charged);
  for (int p = 1; p < int'(SpyPortSlots); p++) begin
    spy_write(RegSpySelect, p);
    spy_read(RegSpyFragLen, cap.frag_len[p], err);
    spy_read(RegSpyFragInfo, cap.frag_info[p], err);
  end
  spy_compare(cap, 0, target, spy_max_event[0]);
  spy_release(cap);
  spy_wait_uncharged();
  spy_finish();
endtask

// Matches that miss for the cap or for the shared pool, then a freeze
task automatic test_spy_miss();
  localparam int CapMisses = 3;
  localparam int PoolMisses = 2;
  tb_spy_capture cap;
  bit frozen;
  int max_event;
  bit [31:0] next_id;
  longint misses;
  logic [31:0] value;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  max_event = spy_max_event[0];
  next_id = 32'd300;
  misses = 0;

  // SPY_CELLS one below the class maximum event size
  note($sformatf("SPY_CELLS %0d, one below the class maximum event size", max_event - 1));
  cfg_write(RegSpyCells, max_event - 1);
  spy_arm(1, 0);
  for (int e = 0; e < CapMisses; e++) begin
    plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
    spy_wait_emitted(next_id);
    next_id++;
    wait_cycles(50);
    misses++;
    mon_expect(SpyMissesStatistic, misses, "SPY_MISSES", 1'b1);
    spy_expect_status(32'h1F, 32'h1, "after a miss");
    mon_expect(RegSpyCharged, 0, "SPY_CHARGED after a miss");
  end
  reg_read(RegIrqStatus, value);
  if (value[IrqSpyFrozen]) tb_fail("SPY_FROZEN cause set by a miss");

  // No shared cells
  note("class 0 reserves the whole buffer, so no shared cell is left");
  wait_drained();
  cfg_write(RegSpyCells, int'(NumCells));
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare, int'(NumCells));
  for (int e = 0; e < PoolMisses; e++) begin
    plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
    spy_wait_emitted(next_id);
    next_id++;
    wait_cycles(50);
    misses++;
    mon_expect(SpyMissesStatistic, misses, "SPY_MISSES", 1'b1);
    spy_expect_status(32'h1F, 32'h1, "after a miss for the pool");
  end

  // Room again: the next match freezes while the spy is still armed
  note($sformatf("SPY_CELLS %0d and no reservation: the next event freezes", max_event));
  wait_drained();
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  cfg_write(RegSpyCells, max_event);
  spy_expect_status(32'h1F, 32'h1, "armed after the misses");
  plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
  next_id++;
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b0);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 1, 0, max_event);
  if (cap.event_id != next_id - 1)
    tb_fail($sformatf("froze 0x%08h, the next event was 0x%08h", cap.event_id, next_id - 1));

  // Armed while frozen: nothing matches and no miss counts until the release
  note("armed again while frozen, one more event, then the release and one more");
  spy_arm(1, 0);
  spy_expect_status(32'h3, 32'h3, "armed while frozen");
  plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
  spy_wait_emitted(next_id);
  next_id++;
  wait_cycles(50);
  mon_expect(SpyMissesStatistic, misses, "SPY_MISSES while frozen", 1'b1);
  mon_expect(RegSpyEventId, cap.event_id, "SPY_EVENT_ID while frozen");
  spy_release(cap);
  spy_wait_uncharged();
  spy_expect_status(32'h3, 32'h1, "armed after the release");
  plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b0);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 1, 0, max_event);
  if (cap.event_id != next_id)
    tb_fail($sformatf("froze 0x%08h after the release, expected 0x%08h", cap.event_id, next_id));
  spy_release(cap);
  spy_wait_uncharged();
  spy_finish(misses);
endtask

// A frozen event that is also copied, released before and after its primary is done
task automatic test_spy_monitor();
  localparam int MonDest = 2;
  tb_spy_capture cap;
  bit frozen;
  bit [31:0] target;
  int dest;
  logic [31:0] value;
  mon_begin(MonDest, 16 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_idle_classes(1);
  spy_class_ports[0] = AllPorts;
  spy_max_event[0] = mon_max_event();
  target = 32'd401;
  for (int pass = 0; pass < 2; pass++) begin
    dest = int'(target % NumDests);
    note($sformatf(
         "pass %0d: event 0x%08h to dest %0d, copied to %0d, released %s its primary is done",
         pass,
         target,
         dest,
         MonDest,
         pass == 0 ? "before" : "after"
         ));
    if (pass == 0) begin
      stall_from[dest]  = cycle;
      stall_until[dest] = MonForever;
    end
    spy_arm(0, target);
    plan_event(target - 1, 0, AllPorts, 0, 60, random_bcid());
    plan_event(target, 0, AllPorts, 0, 60, random_bcid());
    plan_event(target + 1, 0, AllPorts, 0, 60, random_bcid());
    spy_wait_frozen(1'b0, frozen);
    if (!frozen) end_test("no event frozen");
    wait_active = 1'b1;
    while (!mon_copy_times.exists(target)) @(posedge clk);
    wait_active = 1'b0;
    if (pass == 1) begin
      spy_wait_emitted(target);
      wait_cycles(20);
    end
    cap = new();
    spy_capture_event(cap, 1'b1);
    reg_read(RegMonCharged, value);
    note($sformatf("MON_CHARGED %0d, SPY_CHARGED %0d while frozen and copied", value, cap.charged));
    if (pass == 0 && emitted.exists(target)) tb_fail("the primary left a stalled output");
    spy_release(cap);
    if (pass == 0) stall_until[dest] = cycle;
    spy_wait_emitted(target);
    spy_compare(cap, 0, target, spy_max_event[0]);
    spy_wait_uncharged();
    mon_finish();
    mon_expect(RegSpyCharged, 0, "SPY_CHARGED");
    mon_expect_primary(target, 16'(AllPorts));
    if (!mon_copy_times.exists(target)) tb_fail($sformatf("event 0x%08h was not copied", target));
    target += 32'd3 + 32'(NumDests);
    while (int'(target % NumDests) == MonDest) target++;
  end
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  spy_finish();
endtask

// Shadowed writes and run starts refused while frozen, accepted after the drain
task automatic test_spy_cfg_refused();
  tb_spy_capture cap;
  bit frozen;
  bit err;
  bit [31:0] target;
  logic [31:0] rejects;
  logic [31:0] value;
  int cells;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  target = 32'd50;
  spy_arm(0, target);
  for (int e = 48; e < 53; e++) plan_event(32'(e), 0, AllPorts, 0, 30, random_bcid());
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  wait_links_idle();
  spy_wait_emitted(target);
  wait_cycles(300);
  reg_read(RegStatus, value);
  if (value[StatusDrained]) tb_fail("STATUS.DRAINED is set with an event frozen");

  // Refused while frozen
  note("shadowed writes and a run start with every event sent but one frozen");
  reg_read(MonAddrCfgRejects, rejects);
  cells = rng.range(int'(NumCells) / 16, int'(NumCells) / 4);
  reg_write(RegSpyCells, 32'(cells), err);
  if (!err) tb_fail("SPY_CELLS write while frozen was not rejected");
  reg_write(RegPortEnable, 32'h1, err);
  if (!err) tb_fail("PORT_ENABLE write while frozen was not rejected");
  reg_write(RegCtrl, 32'h1 << CtrlRunStart, err);
  if (!err) tb_fail("CTRL.RUN_START while frozen was not rejected");
  mon_expect(RegSpyCells, SpyCellsReset, "SPY_CELLS after a rejected write");
  mon_expect(RegPortEnable, AllPorts, "PORT_ENABLE after a rejected write");
  reg_read(RegIrqStatus, value);
  if (!value[IrqCfgReject]) tb_fail("CFG_REJECT cause not set by a write rejected while frozen");
  mon_expect(MonAddrCfgRejects, longint'(rejects) + 3, "CFG_REJECTS", 1'b1);
  spy_write(RegIrqStatus, 32'h1 << IrqCfgReject);

  // The spy's own registers take writes
  spy_write(RegSpyMatch, 32'h1234_5678);
  spy_write(RegSpySelect, 3);
  spy_write(RegSpyWord, 5);
  spy_disarm();
  mon_expect(RegSpyMatch, 32'h1234_5678, "SPY_MATCH written while frozen");
  mon_expect(RegSpyStatus, 32'h2, "SPY_STATUS after a disarm while frozen");

  // Accepted after the release and the drain
  cap = new();
  spy_capture_event(cap, 1'b0);
  spy_compare(cap, 0, target, spy_max_event[0]);
  spy_release(cap);
  spy_wait_uncharged();
  wait_drained();
  note("released and drained, the same writes again");
  cfg_write(RegSpyCells, 32'(cells));
  mon_expect(RegSpyCells, cells, "SPY_CELLS after an accepted write");
  cfg_write(RegCtrl, 32'h1 << CtrlRunStart);
  mon_expect(MonAddrCfgRejects, longint'(rejects) + 3, "CFG_REJECTS after the accepted writes",
             1'b1);

  // A freeze under the new cap
  note("a run of events after the run start, with a freeze");
  spy_arm(0, 32'd20);
  for (int e = 18; e < 23; e++) plan_event(32'(e), 0, AllPorts, 0, 30, random_bcid());
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b0);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 0, 32'd20, spy_max_event[0]);
  spy_release(cap);
  spy_wait_uncharged();
  spy_finish();
endtask

// Reset with a read of addr offered in the first cycle after it
task automatic spy_reset_with_access(input logic [ApbAddrW-1:0] addr, input bit [31:0] first_id,
                                     output logic [31:0] data, output bit err);
  stop_error_poller();
  apb_lock();
  note($sformatf("asserting reset after %0d fragments and %0d events", frags_in, events_out));
  #2;
  rst_n = 1'b0;
  evb_model_reset();
  foreach (shadow_timeout[c]) shadow_timeout[c] = TimeoutReset;
  shadow_orphan_wait = OrphanWaitReset;
  watchdog_bound = TimeoutReset + OrphanWaitReset + 20_000;
  foreach (links[p]) links[p].frags.delete();
  accept_queue.delete();
  last_accept_cycle = -1000;
  foreach (stall_until[d]) stall_until[d] = cycle;
  spy_mode_now = 0;
  repeat (4) @(posedge clk);

  // Offer a fragment on every port, an accept and the read for the first cycle
  plan_event(first_id, 0, AllPorts, 2, 6, 17);
  void'(add_accept(first_id, 0, 17));
  trig_gap = 0;
  trig_ignore_busy = 1'b1;
  check_first_cycle = 1'b1;
  apb_locked = 1'b0;
  fork
    apb_access(1'b0, addr, '0, 4'h0, data, err);
  join_none
  @(negedge clk);
  rst_n = 1'b1;
  note("reset released");
  wait fork;
  if (!first_cycle_ok) tb_fail("a transfer offered in the first cycle after reset was not taken");
  check_first_cycle = 1'b0;
  trig_gap = 16;
  trig_ignore_busy = 1'b0;
  err_poll_enable = 1'b1;
endtask

// Every spy register at its reset value, and no freeze to read
task automatic spy_expect_reset_values();
  logic [31:0] value;
  bit err;
  mon_expect(RegSpyCtrl, 0, "SPY_CTRL after reset");
  mon_expect(RegSpyMatch, 0, "SPY_MATCH after reset");
  mon_expect(RegSpyStatus, 0, "SPY_STATUS after reset");
  mon_expect(RegSpyCharged, 0, "SPY_CHARGED after reset");
  mon_expect(RegSpyEventId, 0, "SPY_EVENT_ID after reset");
  mon_expect(RegSpyEventInfo, 0, "SPY_EVENT_INFO after reset");
  mon_expect(RegSpyPorts, 0, "SPY_PORTS after reset");
  mon_expect(RegSpySelect, 0, "SPY_SELECT after reset");
  mon_expect(RegSpyWord, 0, "SPY_WORD after reset");
  mon_expect(RegSpyCells, SpyCellsReset, "SPY_CELLS after reset");
  mon_expect(SpyMissesStatistic, 0, "SPY_MISSES after reset", 1'b1);
  spy_read(RegSpyFragLen, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_FRAG_LEN after reset reads 0x%08h, PSLVERR %0b", value, err));
  spy_read(RegSpyData, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_DATA after reset reads 0x%08h, PSLVERR %0b", value, err));
endtask

// Reset while frozen and while armed, then the block and the spy work again
task automatic test_spy_reset();
  tb_spy_capture cap;
  bit frozen;
  bit err;
  int stalled;
  logic [31:0] value;
  bit [31:0] target;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);

  // Frozen, with its output stalled and traffic running
  target = 32'd61;
  stalled = int'(target % NumDests);
  stall_from[stalled] = cycle;
  stall_until[stalled] = MonForever;
  note($sformatf("freezing 0x%08h with dest %0d stalled, then reset", target, stalled));
  spy_arm(0, target);
  plan_gap_max = 10;
  for (int e = 55; e < 80; e++) plan_event(32'(e), 0, AllPorts, 0, 48, random_bcid());
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  reg_read(RegSpyCharged, value);
  if (value == 0) tb_fail("SPY_CHARGED reads zero with an event frozen");
  wait_cycles(rng.range(0, 40));
  spy_reset_with_access(RegSpyStatus, 32'd7000, value, err);
  spy_frozen_resets++;
  if (err || value != 0)
    tb_fail($sformatf(
            "SPY_STATUS in the first cycle after reset reads 0x%02h, PSLVERR %0b", value, err));
  spy_expect_reset_values();
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the reset");

  // Armed for an event not yet sent, with a data read in the first cycle
  note("armed for event 7120 under traffic of events 7010 to 7019, then reset");
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  stall_from[1]  = cycle;
  stall_until[1] = MonForever;
  spy_arm(0, 7120);
  for (int e = 7010; e < 7020; e++) plan_event(32'(e), 0, AllPorts, 0, 48, random_bcid());
  wait_cycles(rng.range(100, 300));
  spy_expect_status(32'h3, 32'h1, "before the reset");
  spy_reset_with_access(RegSpyData, 32'd7100, value, err);
  spy_armed_resets++;
  if (!err || value != 0)
    tb_fail($sformatf(
            "SPY_DATA in the first cycle after reset reads 0x%08h, PSLVERR %0b", value, err));
  spy_expect_reset_values();

  // Events after the reset, none frozen, then a freeze
  note("events 7110 to 7131 after the reset with the spy disarmed, then one frozen");
  wait_drained();
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  for (int e = 7110; e < 7132; e++) plan_event(32'(e), 0, AllPorts, 0, 48, random_bcid());
  wait_links_idle();
  wait_drained();
  mon_expect(RegSpyStatus, 0, "SPY_STATUS after events with the spy disarmed by reset");
  spy_arm(2, 1);
  plan_event(32'd7133, 0, AllPorts, 0, 48, random_bcid());
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b1);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 2, 1, spy_max_event[0]);
  spy_release(cap);
  spy_wait_uncharged();
  plan_gap_max = 0;
  spy_finish();
endtask

// A broken link and a data error placed in a frozen event after its primary left
task automatic test_spy_link_error();
  localparam int Target = 2;
  localparam int LinkCell = 9;
  localparam int BehindCell = 13;
  localparam int DataCell = 10;
  localparam int DataWord = 6;
  tb_spy_capture cap;
  cell_place_t place;
  cell_place_t next;
  bit frozen;
  bit done;
  bit found;
  bit err;
  int bits[$];
  int first_bit;
  int second_bit;
  int word;
  bit [31:0] mask;
  bit [31:0] expected;
  logic [31:0] value;
  logic [31:0] position;
  int words;
  note("one port: a double error in the link of cell 9 and in a data word of cell 10 while frozen");
  check_irq_at_finish = 1'b1;
  map_cell_tiles();
  cfg_write(RegPortEnable, 32'h1);
  cfg_write(RegDestEnable, 32'h3);
  spy_class(0, 1, 0, PolicyModulo, 32'h1, 16);
  spy_idle_classes(1);
  spy_arm(0, Target);
  mon_fault_event(Target);
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  spy_wait_emitted(Target);
  wait_cycles(50);

  // Break the link that leads from cell 9 to cell 13, and two bits of one data word
  find_cell(Target, LinkCell, place, found);
  if (found) find_cell(Target, BehindCell, next, found);
  if (!found) end_test("stored cells not found");
  bits = '{0, 3};
  flip_link(place, next, bits, done);
  if (!done) end_test("link not broken");
  if (evb_model_memory_fault(3, 0, Target, LinkCell, 0) != 0)
    tb_fail($sformatf("model refused the link fault: %s", evb_model_message()));
  find_cell(Target, DataCell, place, found);
  if (!found) end_test("stored cells not found");
  word = DataCell * int'(CellWords) + DataWord;
  first_bit = rng.range(0, 15);
  second_bit = rng.range(16, 31);
  flip_cell_bit(place, word_bit(DataWord) + first_bit);
  flip_cell_bit(place, word_bit(DataWord) + second_bit);
  mask = (32'h1 << first_bit) | (32'h1 << second_bit);
  if (evb_model_memory_fault(2, 0, Target, word, int'(mask)) != 0)
    tb_fail($sformatf("model refused the data fault: %s", evb_model_message()));

  // Read in order and watch the error bits appear where the reads meet them
  cap = new();
  reg_read(RegSpyStatus, cap.status);
  reg_read(RegSpyEventId, cap.event_id);
  reg_read(RegSpyEventInfo, cap.info);
  reg_read(RegSpyPorts, cap.ports);
  reg_read(RegSpyCharged, cap.charged);
  for (int p = 1; p < int'(SpyPortSlots); p++) begin
    spy_write(RegSpySelect, p);
    spy_read(RegSpyFragLen, cap.frag_len[p], err);
    spy_read(RegSpyFragInfo, cap.frag_info[p], err);
  end
  spy_write(RegSpySelect, 0);
  spy_read(RegSpyFragLen, cap.frag_len[0], err);
  spy_read(RegSpyFragInfo, cap.frag_info[0], err);
  words = int'(cap.frag_len[0][28:16]);
  if (words != int'(FaultFragWords))
    tb_fail($sformatf("%0d stored words, expected %0d", words, FaultFragWords));
  spy_write(RegSpyWord, 0);
  for (int w = 0; w < words; w++) begin
    if (w == DataCell * int'(CellWords))
      spy_expect_status(32'hC, 32'h0, "before the cell with the data error");
    if (w == BehindCell * int'(CellWords)) begin
      spy_expect_status(32'h1C, 32'h4, "before the word behind the broken link");
      spy_read_word(cap, 0, w, value, err);
      if (!err) tb_fail($sformatf("word %0d behind the broken link took no PSLVERR", w));
      reg_read(RegSpyWord, position);
      if (int'(position) != w)
        tb_fail($sformatf("SPY_WORD reads %0d after the failed read of word %0d", position, w));
      spy_expect_status(32'h1C, 32'hC, "after the read behind the broken link");
      w = (BehindCell + 1) * int'(CellWords);
      spy_write(RegSpyWord, w);
    end
    spy_read_word(cap, 0, w, value, err);
    expected = fault_word(Target, w);
    if (w == word) expected ^= mask;
    if (err) tb_fail($sformatf("word %0d ended with PSLVERR", w));
    else if (value != expected)
      tb_fail($sformatf("word %0d reads 0x%08h, stored 0x%08h", w, value, expected));
  end
  spy_read_word(cap, 0, words, value, err);
  if (!err) tb_fail("read past the stored words took no PSLVERR");
  reg_read(RegSpyStatus, cap.status);
  spy_compare(cap, 0, Target, 16);

  // Release, and the drain counts the cells the freeing could not reach
  spy_release(cap);
  spy_wait_uncharged();
  wait_drained();
  mon_settle_model();
  reg_check(AddrLeakedCells, "LEAKED_CELLS");
  reg_read(AddrLeakedCells, value);
  if (value == 0) tb_fail("no leaked cell was counted");
  reg_read(AddrEccUncorrectable, value);
  note($sformatf("ECC_UNCORRECTABLE = %0d", value));
  if (value < 3)
    tb_fail($sformatf(
            "ECC_UNCORRECTABLE reads %0d, below the data read, a spy read and the freeing of the link",
            value
            ));
  reg_read(RegIrqStatus, value);
  if (!value[IrqLeak]) tb_fail("LEAK cause not set at the drain");
  if (!value[IrqEccUncorrectable]) tb_fail("ECC_UNCORRECTABLE cause not set");
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the drain");

  // A clean freeze after the recovery
  note("a clean event frozen after the recovery");
  reg_write(RegIrqStatus, 32'hFF, err);
  spy_arm(0, 4);
  mon_fault_event(4);
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b1);
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 0, 4, 16);
  spy_release(cap);
  spy_wait_uncharged();
endtask

// Stalled destination, fillers and target of the arming trials
localparam int SpyMeetDest = 1;
localparam int SpyFillerClass = 2;
bit [31:0] spy_meet_id;

function automatic bit [31:0] spy_meet_next();
  while (int'(spy_meet_id % NumDests) != SpyMeetDest) spy_meet_id++;
  spy_meet_id++;
  return spy_meet_id - 1;
endfunction

// Check the words a trial read against the model
task automatic spy_check_words(tb_spy_capture cap, bit [31:0] event_id);
  int value;
  int fault;
  int known;
  foreach (cap.value[key]) begin
    if (cap.error[key]) continue;
    known = evb_model_spy_word(int'(event_id), key / 8192, key % 8192, value, fault);
    if (known == 0 || fault != 0 || cap.value[key] != 32'(value)) begin
      tb_fail($sformatf(
              "port %0d word %0d read 0x%08h while frozen, model has %0d 0x%08h fault %0d",
              key / 8192,
              key % 8192,
              cap.value[key],
              known,
              value,
              fault
              ));
    end
  end
endtask

// One trial of writes hammered around the dispatch of a queued event
task automatic spy_hammer_trial(int kind, output bit frozen_out);
  tb_spy_capture cap;
  bit match_writes;
  bit release_writes;
  bit err;
  logic [31:0] value;
  int successes;
  bit [31:0] target;
  bit [31:0] other;
  bit arm_last;
  bit [31:0] match_last;
  logic [31:0] status;
  logic [31:0] misses;
  longint release_at;
  longint stop_at;
  int writes;
  match_writes = kind == 1;
  release_writes = kind == 2;
  successes = 0;
  cap = new();
  reg_read(SpyMissesStatistic, misses);
  stall_from[SpyMeetDest]  = cycle;
  stall_until[SpyMeetDest] = MonForever;
  for (int f = 0; f < int'(MonTakenAhead) + 2; f++) begin
    void'(plan_fragment(0, spy_meet_next(), SpyFillerClass, random_bcid(), 0));
  end
  target = spy_meet_next();
  other  = target ^ 32'h8000_0000;
  plan_event(target, 0, AllPorts, 4, 12, random_bcid());
  wait_links_idle();
  wait_cycles(100);

  // Alternate the writes from before the release to well after it
  if (match_writes) spy_arm(0, other);
  else if (release_writes) spy_arm(0, target);
  else spy_write(RegSpyMatch, target);
  spy_write(RegSpySelect, 0);
  spy_write(RegSpyWord, 0);
  release_at = cycle + 20 + rng.range(0, 7);
  stop_at = release_at + 200;
  stall_until[SpyMeetDest] = release_at;
  arm_last = match_writes;
  match_last = match_writes ? other : target;
  writes = 0;
  while (cycle < stop_at) begin
    if (match_writes) begin
      match_last = (writes % 2 == 0) ? target : other;
      spy_write(RegSpyMatch, match_last);
    end else if (release_writes) begin
      if (writes % 2 == 0) begin
        spy_ctrl(1'b0, 1'b0, 1'b1, 0);
      end else begin
        spy_read(RegSpyData, value, err);
        if (err && value != 0) tb_fail($sformatf("SPY_DATA reads 0x%08h with PSLVERR", value));
        if (!err) begin
          cap.value[tb_spy_capture::key(0, successes)] = value;
          cap.error[tb_spy_capture::key(0, successes)] = 1'b0;
          successes++;
        end
      end
    end else begin
      arm_last = writes % 2 == 0;
      spy_ctrl(arm_last, !arm_last, 1'b0, 0);
    end
    writes++;
    repeat (rng.range(0, 2)) @(posedge clk);
  end
  spy_wait_emitted(target);
  wait_cycles(20);

  // Any outcome the arming allows, with the final write deciding ARMED
  reg_read(RegSpyStatus, status);
  frozen_out = status[SpyStatusFrozen];
  note($sformatf(
       "%0d %s accesses, last %s, the target 0x%08h %s",
       writes,
       match_writes ? "SPY_MATCH" : (release_writes ? "release and data" : "arm and disarm"),
       match_writes ? (match_last == target ? "the target" : "another ID") :
                 (release_writes ? "a release" : (arm_last ? "ARM" : "DISARM")),
       target,
       frozen_out ? "frozen" : "not frozen"
       ));
  if (release_writes) begin
    // Armed throughout with room for the charge, so the target froze at its dispatch
    mon_expect(RegSpyEventId, target, "SPY_EVENT_ID after the release accesses");
    if (status[SpyStatusArmed])
      tb_fail($sformatf("SPY_STATUS 0x%02h: still armed after the freeze", status));
    note($sformatf("%0d data reads succeeded while frozen", successes));
    if (frozen_out) begin
      reg_read(RegSpyEventInfo, cap.info);
      reg_read(RegSpyPorts, cap.ports);
      reg_read(RegSpyCharged, cap.charged);
      cap.status   = status;
      cap.event_id = target;
      spy_write(RegSpySelect, 0);
      spy_read(RegSpyFragLen, cap.frag_len[0], err);
      spy_read(RegSpyFragInfo, cap.frag_info[0], err);
      for (int p = 1; p < int'(SpyPortSlots); p++) begin
        cap.frag_len[p]  = '0;
        cap.frag_info[p] = '0;
      end
    end
  end else if (match_writes) begin
    if (status[SpyStatusArmed] == frozen_out)
      tb_fail($sformatf("SPY_STATUS 0x%02h: ARMED must clear with the freeze and only then", status
              ));
  end else if (status[SpyStatusArmed] != arm_last) begin
    tb_fail($sformatf("SPY_STATUS 0x%02h after a last %s write", status, arm_last ? "ARM" : "DISARM"
            ));
  end
  mon_expect(SpyMissesStatistic, misses, "SPY_MISSES after the trial", 1'b1);
  if (frozen_out && !release_writes) begin
    cap = new();
    spy_capture_event(cap, 1'b0);
    spy_compare(cap, 0, target, spy_max_event[0]);
  end
  if (frozen_out) spy_release(cap);
  if (release_writes) spy_check_words(cap, target);
  spy_disarm();
  spy_wait_uncharged();
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
endtask

// One trial of a release timed against the last beat of the frozen primary
task automatic spy_release_trial(int offset, output int miss);
  tb_spy_capture cap;
  bit [31:0] target;
  bit frozen;
  bit err;
  logic [31:0] value;
  longint release_stall;
  longint done_cycle;
  int beats;
  stall_from[SpyMeetDest] = cycle;
  stall_until[SpyMeetDest] = MonForever;
  target = spy_meet_next();
  spy_arm(0, target);
  plan_event(target, 0, AllPorts, 8, 8, random_bcid());
  beats = 2 + 2 * int'(NumPorts);
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  reg_read(RegSpyStatus, cap.status);
  reg_read(RegSpyEventId, cap.event_id);
  reg_read(RegSpyEventInfo, cap.info);
  reg_read(RegSpyPorts, cap.ports);
  reg_read(RegSpyCharged, cap.charged);
  for (int p = 0; p < int'(SpyPortSlots); p++) begin
    spy_write(RegSpySelect, p);
    spy_read(RegSpyFragLen, cap.frag_len[p], err);
    spy_read(RegSpyFragInfo, cap.frag_info[p], err);
  end
  wait_cycles(20);

  // Release the output, and the spy at the planned cycle
  release_stall = cycle + 30;
  stall_until[SpyMeetDest] = release_stall;
  spy_write_at(RegSpyCtrl, 32'h1 << SpyCtrlRelease, release_stall + beats + offset, err,
               done_cycle);
  if (err) tb_fail("release write ended with PSLVERR");
  spy_read(RegSpyData, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_DATA right after the release reads 0x%08h, PSLVERR %0b", value, err));
  spy_read(RegSpyFragLen, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_FRAG_LEN right after the release reads 0x%08h, PSLVERR %0b", value, err
            ));
  spy_wait_emitted(target);
  while (!spy_primary_last.exists(target)) @(posedge clk);
  miss = int'(done_cycle - spy_primary_last[target]);
  note($sformatf(
       "release write at %0d, primary 0x%08h from %0d to %0d, output released at %0d: %0d cycles off",
       done_cycle,
       target,
       spy_primary_first[target],
       spy_primary_last[target],
       release_stall,
       miss
       ));
  spy_compare(cap, 0, target, spy_max_event[0]);
  spy_wait_uncharged();
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
endtask

// Arming, matching and releasing writes that meet the block's own steps
task automatic test_spy_meet();
  localparam int HammerTrials = 9;
  localparam int ReleaseTrials = 14;
  int frozen_count;
  int miss;
  int offset;
  int centre;
  int sweep;
  bit found;
  bit frozen;
  int hits[int];
  spy_meet_id = 32'd500;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_class(SpyFillerClass, 1, 0, PolicyModulo, 32'h1, 1);
  spy_idle_classes(3);
  spy_class(1, 1, 0, PolicyModulo, 32'h0, 1);
  stop_error_poller();

  // Arm and disarm, then SPY_MATCH, around the dispatch
  frozen_count = 0;
  for (int t = 0; t < HammerTrials; t++) begin
    spy_hammer_trial(t % 3, frozen);
    if (frozen) frozen_count++;
  end
  $display("FIGURE spy_meet_hammer_frozen %0d of %0d info", frozen_count, HammerTrials);

  // Release writes steered onto the last beat of the frozen primary, then swept around it
  offset = 0;
  centre = 0;
  found  = 1'b0;
  sweep  = 0;
  for (int t = 0; t < ReleaseTrials; t++) begin
    spy_release_trial(offset, miss);
    hits[miss] = 1'b1;
    if (miss == 0 && !found) begin
      found  = 1'b1;
      centre = offset;
    end
    if (!found) begin
      offset -= miss;
      if (offset > 60) offset = 60;
      if (offset < -60) offset = -60;
    end else begin
      sweep++;
      if (sweep > 4) break;
      offset = centre + ((sweep % 2 == 1) ? (sweep + 1) / 2 : -(sweep / 2));
    end
  end
  $display("FIGURE spy_meet_release_at_end_hits %0d target>=1 %s", hits.exists(0), hits.exists(0
           ) ? "PASS" : "FAIL");
  if (!hits.exists(0)) tb_fail("no release write met the last beat of its primary");
  if (!hits.exists(-1) && !hits.exists(-2)) tb_fail("no release write just before the last beat");
  if (!hits.exists(1) && !hits.exists(2)) tb_fail("no release write just after the last beat");
  err_poll_enable = 1'b1;
  spy_finish();
endtask

// Reads with nothing frozen, ports without a fragment, words past the end
task automatic test_spy_not_frozen();
  tb_spy_capture cap;
  bit frozen;
  bit err;
  logic [31:0] value;
  logic [31:0] ports;
  int gap;
  int stored;
  note("reset values and reads with nothing frozen");
  spy_expect_reset_values();
  spy_write(RegSpyWord, 9);
  spy_read(RegSpyData, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_DATA with nothing frozen reads 0x%08h, PSLVERR %0b", value, err));
  mon_expect(RegSpyWord, 9, "SPY_WORD after a failed read");
  spy_read(RegSpyFragInfo, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_FRAG_INFO with nothing frozen reads 0x%08h, PSLVERR %0b", value, err));

  // Read-write fields and read-only writes
  spy_write(RegSpyMatch, 32'hDEAD_BEEF);
  mon_expect(RegSpyMatch, 32'hDEAD_BEEF, "SPY_MATCH");
  spy_write(RegSpySelect, 32'hFFFF_FFFF);
  mon_expect(RegSpySelect, 32'hF, "SPY_SELECT");
  spy_write(RegSpyWord, 32'hFFFF_FFFF);
  mon_expect(RegSpyWord, 32'hFFF, "SPY_WORD");
  spy_write(RegSpyCtrl, 32'h3 << SpyCtrlModeLow);
  mon_expect(RegSpyCtrl, 0, "SPY_CTRL after MODE 3 without ARM");
  spy_write(RegSpyCtrl,
            (32'h2 << SpyCtrlModeLow) | (32'h1 << SpyCtrlArm) | (32'h1 << SpyCtrlDisarm));
  mon_expect(RegSpyCtrl, 32'h2 << SpyCtrlModeLow, "SPY_CTRL after ARM and DISARM with MODE 2");
  spy_expect_status(32'h1F, 32'h0, "after ARM and DISARM in one write");
  spy_write(RegSpyCtrl, (32'h3 << SpyCtrlModeLow) | (32'h1 << SpyCtrlRelease));
  mon_expect(RegSpyCtrl, 32'h2 << SpyCtrlModeLow, "SPY_CTRL after a release with nothing frozen");
  spy_expect_status(32'h1F, 32'h0, "after a release with nothing frozen");
  spy_write(RegSpyStatus, 32'h1F);
  spy_write(RegSpyEventId, 32'h1);
  mon_expect(RegSpyStatus, 0, "SPY_STATUS after a write");
  mon_expect(RegSpyEventId, 0, "SPY_EVENT_ID after a write");

  // Mode 3 matches nothing
  note("armed in mode 3 under traffic: nothing freezes");
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  ports = spy_random_ports(1);
  if (ports == AllPorts) ports = AllPorts & ~32'h2;
  spy_class(1, 1, 0, PolicyModulo, ports, SpySmallShare);
  spy_idle_classes(2);
  spy_arm(3, 0);
  for (int e = 10; e < 18; e++)
    plan_event(32'(e), e % 2, spy_class_ports[e%2], 0, 30, random_bcid());
  wait_links_idle();
  wait_drained();
  spy_expect_status(32'h1F, 32'h1, "armed in mode 3 after eight events");
  mon_expect(SpyMissesStatistic, 0, "SPY_MISSES", 1'b1);

  // A frozen event of a class without every port, with an empty fragment
  note($sformatf("freezing a class 1 event on ports %04h, one fragment empty", ports));
  spy_arm(1, 1);
  gap = 0;
  for (int p = 0; p < int'(NumPorts); p++) begin
    if (ports[p]) void'(plan_fragment(p, 32'd20, 1, 77, gap == 0 ? 0 : rng.range(1, 60)));
    if (ports[p]) gap++;
  end
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b1);
  for (int p = 0; p < int'(SpyPortSlots); p++) begin
    stored = int'(cap.frag_len[p][28:16]);
    if (p >= int'(NumPorts) || !ports[p]) begin
      if (cap.frag_len[p] != 0 || cap.frag_info[p] != 0)
        tb_fail($sformatf(
                "port %0d has no fragment, descriptor 0x%08h 0x%08h",
                p,
                cap.frag_len[p],
                cap.frag_info[p]
                ));
      if (!cap.error[tb_spy_capture::key(p, 0)])
        tb_fail($sformatf("SPY_DATA of port %0d with no fragment took no PSLVERR", p));
    end
  end
  spy_wait_emitted(cap.event_id);
  spy_compare(cap, 1, 1, spy_max_event[1]);

  // Beyond the stored words on a port with a fragment
  for (int p = 0; p < int'(NumPorts); p++) begin
    if (!ports[p]) continue;
    stored = int'(cap.frag_len[p][28:16]);
    spy_write(RegSpySelect, p);
    spy_write(RegSpyWord, stored + 5);
    spy_read(RegSpyData, value, err);
    if (!err || value != 0)
      tb_fail($sformatf(
              "SPY_DATA of port %0d word %0d reads 0x%08h, PSLVERR %0b", p, stored + 5, value, err
              ));
    mon_expect(RegSpyWord, stored + 5, "SPY_WORD after a read past the stored words");
  end
  spy_release(cap);
  spy_read(RegSpyFragLen, value, err);
  if (!err || value != 0)
    tb_fail($sformatf("SPY_FRAG_LEN after the release reads 0x%08h, PSLVERR %0b", value, err));
  mon_expect(RegSpyPorts, cap.ports, "SPY_PORTS after the release");
  mon_expect(RegSpyEventInfo, cap.info, "SPY_EVENT_INFO after the release");
  spy_ctrl(1'b0, 1'b0, 1'b1, 1);
  spy_wait_uncharged();
  spy_finish();
endtask

// First beat of each copy, and the last rise of irq_o
longint spy_copy_first[bit [31:0]];
bit spy_edge_open[NumDests];
longint spy_irq_rise = -1;
bit spy_irq_last = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (spy_edge_open[d]) spy_edge_open[d] = 1'b0;
    spy_irq_last = 1'b0;
  end else begin
    if (irq && !spy_irq_last) spy_irq_rise = cycle;
    spy_irq_last = irq;
    for (int d = 0; d < NumDests; d++) begin
      if (evt_tvalid[d] && evt_tready[d]) begin
        if (!spy_edge_open[d] && evt_tdata[d][4]) spy_copy_first[evt_tdata[d][63:32]] = cycle;
        spy_edge_open[d] = !evt_tlast[d];
      end
    end
  end
end

// Issue a read whose access phase ends at a given cycle, if it is still ahead
task automatic spy_read_at(input logic [ApbAddrW-1:0] addr, input longint done_at,
                           output logic [31:0] data, output bit err, output longint done_cycle);
  apb_lock();
  apb_request_write = 1'b0;
  apb_request_addr = addr;
  apb_request_data = '0;
  apb_request_strb = 4'h0;
  apb_request_start = done_at - 2;
  apb_done = 1'b0;
  apb_request = 1'b1;
  while (!apb_done) @(posedge clk);
  data = apb_result_data;
  err = apb_result_err || apb_aborted;
  done_cycle = apb_done_cycle;
  apb_locked = 1'b0;
endtask

// Poll a charge register until it reads the value expected
task automatic spy_wait_charge(input logic [ApbAddrW-1:0] addr, input int expected,
                               input string name);
  logic [31:0] value;
  longint start;
  start = cycle;
  forever begin
    reg_read(addr, value);
    if (int'(value) == expected) break;
    if (cycle - start > SpyChargeBound) begin
      tb_fail(
          $sformatf(
          "%s still reads %0d after %0d cycles, expected %0d", name, value, SpyChargeBound, expected
          ));
      break;
    end
    wait_cycles(8);
  end
  note($sformatf("%s reads %0d after %0d cycles", name, expected, cycle - start));
endtask

// Plan events of class 0 for the destinations other than one
function automatic void spy_plan_others(inout bit [31:0] next_id, input int count, input int dest);
  for (int e = 0; e < count; e++) begin
    while (int'(next_id % NumDests) == dest) next_id++;
    plan_event(next_id, 0, AllPorts, 0, 40, random_bcid());
    next_id++;
  end
endfunction

// Report the spy state once the fragments are in
task automatic spy_report_armed(string when);
  logic [31:0] status;
  logic [31:0] misses;
  logic [31:0] charged;
  wait_links_idle();
  wait_cycles(300);
  reg_read(RegSpyStatus, status);
  reg_read(SpyMissesStatistic, misses);
  reg_read(RegSpyCharged, charged);
  note($sformatf(
       "%s: SPY_STATUS 0x%02h, SPY_MISSES %0d, SPY_CHARGED %0d", when, status, misses, charged));
endtask

// Second freeze while the first released event still waits at its stalled output
localparam int SpyRefreezeDest = 2;

task automatic spy_refreeze_pass(bit second_released_first, inout bit [31:0] next_id);
  tb_spy_capture first;
  tb_spy_capture second;
  tb_spy_capture again;
  bit frozen;
  bit [31:0] first_id;
  bit [31:0] second_id;
  int charge;
  charge = spy_max_event[0];
  note($sformatf(
       "dest %0d stalled, A and B frozen there in turn, B released %s the output",
       SpyRefreezeDest,
       second_released_first ? "before" : "after"
       ));
  stall_from[SpyRefreezeDest]  = cycle;
  stall_until[SpyRefreezeDest] = MonForever;

  // Freeze A at the stalled output, read it and release it. IDs rise with
  // each event planned, so that none is late behind the watermark.
  spy_arm(2, SpyRefreezeDest);
  spy_plan_others(next_id, 4, SpyRefreezeDest);
  while (int'(next_id % NumDests) != SpyRefreezeDest) next_id++;
  first_id = next_id;
  next_id++;
  plan_event(first_id, 0, AllPorts, 8, 40, random_bcid());
  spy_report_armed("A closed");
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  first = new();
  spy_capture_event(first, 1'b1);
  if (first.event_id != first_id)
    tb_fail($sformatf("froze 0x%08h, expected A 0x%08h", first.event_id, first_id));
  if (emitted.exists(first_id)) tb_fail("A left its stalled output");
  spy_release(first);
  mon_expect(RegSpyCharged, charge, "SPY_CHARGED after the release of A, still waiting");

  // Freeze B while A waits
  spy_arm(2, SpyRefreezeDest);
  while (int'(next_id % NumDests) != SpyRefreezeDest) next_id++;
  second_id = next_id;
  next_id++;
  plan_event(second_id, 0, AllPorts, 8, 40, random_bcid());
  spy_plan_others(next_id, 4, SpyRefreezeDest);
  spy_report_armed("B closed");
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  second = new();
  spy_capture_event(second, 1'b1);
  if (second.event_id != second_id)
    tb_fail($sformatf("froze 0x%08h, expected B 0x%08h", second.event_id, second_id));
  if (int'(second.charged) != 2 * charge)
    tb_fail($sformatf(
            "SPY_CHARGED reads %0d with A waiting and B frozen, expected two charges of %0d",
            second.charged,
            charge
            ));
  if (emitted.exists(first_id) || emitted.exists(second_id))
    tb_fail("A or B left the stalled output");
  if (second_released_first) begin
    spy_release(second);
    mon_expect(RegSpyCharged, 2 * charge, "SPY_CHARGED with A and B released and waiting");
  end

  // Unstall, A is freed and B keeps its cells until its own release
  stall_until[SpyRefreezeDest] = cycle;
  spy_wait_emitted(first_id);
  spy_wait_emitted(second_id);
  spy_compare(first, 2, SpyRefreezeDest, charge);
  spy_compare(second, 2, SpyRefreezeDest, -1);
  if (!second_released_first) begin
    spy_wait_charge(RegSpyCharged, charge, "SPY_CHARGED with B frozen and A sent");
    wait_cycles(200);
    mon_expect(RegSpyCharged, charge, "SPY_CHARGED 200 cycles later");
    spy_expect_status(32'h3, 32'h2, "with B frozen after A is freed");
    mon_expect(RegSpyEventId, second_id, "SPY_EVENT_ID with B frozen");
    again = new();
    spy_capture_event(again, 1'b1);
    spy_compare(again, 2, SpyRefreezeDest, charge);
    spy_release(again);
  end
  spy_wait_uncharged();
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the pass");
endtask

task automatic test_spy_refreeze();
  bit [31:0] next_id;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  next_id = 32'd600;
  spy_refreeze_pass(1'b0, next_id);
  spy_refreeze_pass(1'b1, next_id);
  spy_finish();
endtask

// Copied events at a primary output held by fillers, and an idle MON_DEST
localparam int SpyCopyMonDest = 3;
localparam int SpyCopyFirst = -6;
localparam int SpyCopyLast = 9;

// One trial: the primary output is released so that its first filler ends
// goal cycles after the last beat of the target's copy, and the target is
// taken by the output when that filler's place frees
task automatic spy_copy_trial(int mode, int goal, inout int lead, output int landed);
  tb_spy_capture cap;
  tb_frag frag;
  bit [31:0] fillers[$];
  bit [31:0] target;
  int lengths[$];
  int beats;
  int charge;
  int bcid;
  bit kept;
  bit fallen;
  bit frozen;
  longint release_primary;
  longint release_write;
  longint filler_end;
  longint copy_last;
  longint sample_cycle[$];
  int sample_value[$];
  logic [31:0] value;
  charge = mon_max_event();
  stall_from[SpyMeetDest] = cycle;
  stall_until[SpyMeetDest] = MonForever;
  for (int f = 0; f < int'(MonTakenAhead); f++) begin
    fillers.push_back(spy_meet_next());
    frag = plan_fragment(0, fillers[f], SpyFillerClass, random_bcid(), 0);
  end
  wait_links_idle();
  wait_cycles(100);

  // Target of fixed length, so that its copy takes the same time in every trial
  target = spy_meet_next();
  if (mode == 0) spy_arm(0, target);
  else spy_arm(3, 0);
  bcid = random_bcid();
  for (int p = 0; p < int'(NumPorts); p++) begin
    lengths.push_back(8);
    frag = plan_fragment(p, target, 0, bcid, 8);
  end
  beats = mon_beats(lengths);
  wait_active = 1'b1;
  while (!spy_copy_first.exists(target)) @(posedge clk);
  wait_active = 1'b0;

  // Release the primary output from the copy's first beat
  release_primary = spy_copy_first[target] + beats - 1 + goal - lead;
  if (release_primary < cycle + 2) release_primary = cycle + 2;
  stall_until[SpyMeetDest] = release_primary;

  // Sample MON_CHARGED until both sends are done
  forever begin
    reg_read(RegMonCharged, value);
    sample_cycle.push_back(apb_done_cycle);
    sample_value.push_back(int'(value));
    if (spy_copy_last.exists(
            target
        ) && spy_primary_last.exists(
            target
        ) && (value == 0 || mode == 0))
      break;
    if (cycle - release_primary > SpyChargeBound) begin
      tb_fail($sformatf("MON_CHARGED reads %0d %0d cycles after the release", value, SpyChargeBound
              ));
      break;
    end
  end
  copy_last  = spy_copy_last[target];
  filler_end = MonForever;
  foreach (fillers[f]) begin
    if (spy_primary_last.exists(fillers[f]) && spy_primary_last[fillers[f]] < filler_end)
      filler_end = spy_primary_last[fillers[f]];
  end
  landed = int'(filler_end - copy_last);
  lead += landed - goal;
  kept = copy_last >= spy_primary_first[target];
  release_write = -1;

  // Read and release the frozen target
  if (mode == 0) begin
    spy_expect_status(32'h3, 32'h2, "with the target frozen after both sends");
    cap = new();
    spy_capture_event(cap, 1'b0);
    spy_compare(cap, 0, target, charge);
    reg_read(RegMonCharged, value);
    sample_cycle.push_back(apb_done_cycle);
    sample_value.push_back(int'(value));
    release_write = cycle;
    spy_release(cap);
    spy_wait_uncharged();
    do begin
      reg_read(RegMonCharged, value);
      sample_cycle.push_back(apb_done_cycle);
      sample_value.push_back(int'(value));
    end while (value != 0 && cycle - release_write < SpyChargeBound);
  end
  note($sformatf(
       "mode %0d, goal %0d: copy of 0x%08h %0d to %0d, primary %0d to %0d, first filler end %0d, %0d from the copy's end%s",
       mode,
       goal,
       target,
       spy_copy_first[target],
       copy_last,
       spy_primary_first[target],
       spy_primary_last[target],
       filler_end,
       landed,
       kept ? ", kept" : ""
       ));

  // One return of the charge, held while the copy or a kept primary can still read
  fallen = 1'b0;
  foreach (sample_value[i]) begin
    if (sample_value[i] != 0 && sample_value[i] != charge)
      tb_fail($sformatf(
              "MON_CHARGED reads %0d at %0d, one charge is %0d",
              sample_value[i],
              sample_cycle[i],
              charge
              ));
    if (sample_value[i] == 0) fallen = 1'b1;
    else if (fallen)
      tb_fail($sformatf("MON_CHARGED rose again to %0d at %0d", sample_value[i], sample_cycle[i]));
    if (sample_value[i] == 0 && sample_cycle[i] <= copy_last)
      tb_fail($sformatf(
              "MON_CHARGED reads 0 at %0d, before the copy's last beat at %0d",
              sample_cycle[i],
              copy_last
              ));
    if (kept && sample_value[i] == 0 &&
        (sample_cycle[i] <= spy_primary_last[target] || sample_cycle[i] <= release_write))
      tb_fail($sformatf(
              "MON_CHARGED reads 0 at %0d with the primary kept, before its end at %0d or the release at %0d",
              sample_cycle[i],
              spy_primary_last[target],
              release_write
              ));
  end
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
  mon_expect(RegMonCharged, 0, "MON_CHARGED after the trial");
  mon_expect(RegSpyCharged, 0, "SPY_CHARGED after the trial");
  mon_expect(MonAddrDoubleFrees, 0, "DOUBLE_FREES", 1'b1);
  mon_expect(AddrLeakedCells, 0, "LEAKED_CELLS", 1'b1);
endtask

task automatic test_spy_copy_meet();
  int mode;
  int lead;
  int landed;
  int reach;
  int trials;
  int missing;
  bit covered [int];
  spy_meet_id = 32'd800;
  mon_begin(SpyCopyMonDest, 16 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_idle_classes(1);
  mon_class(SpyFillerClass, 1, 0, PolicyModulo, 32'h1, 0, 0, 1);
  spy_class_ports[0] = AllPorts;
  spy_max_event[0]   = mon_max_event();
  stop_error_poller();
  lead = 3;
  for (int pass = 0; pass < 2; pass++) begin
    mode = pass == 0 ? 3 : 0;
    note($sformatf(
         "spy in mode %0d, the first filler's end swept from %0d to %0d around the copy's last beat",
         mode,
         SpyCopyFirst,
         SpyCopyLast
         ));
    covered.delete();
    reach  = SpyCopyFirst;
    trials = 0;
    while (reach <= SpyCopyLast && trials < 2 * (SpyCopyLast - SpyCopyFirst + 1)) begin
      spy_copy_trial(mode, reach, lead, landed);
      trials++;
      covered[landed] = 1'b1;
      while (reach <= SpyCopyLast && covered.exists(reach)) reach++;
    end
    missing = 0;
    for (int k = SpyCopyFirst; k <= SpyCopyLast; k++) if (!covered.exists(k)) missing++;
    $display("FIGURE spy_copy_meet_mode%0d_cycles_missed %0d target==0 %s", mode, missing,
             missing == 0 ? "PASS" : "FAIL");
    if (missing != 0)
      tb_fail($sformatf(
              "%0d cycles of %0d to %0d not reached in %0d trials",
              missing,
              SpyCopyFirst,
              SpyCopyLast,
              trials
              ));
  end
  mon_finish();
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  err_poll_enable = 1'b1;
  spy_finish();
endtask

// One trial of a release write timed against the last beat of the frozen
// event's primary (goal 0) or copy (goal 1), with the other end 50 cycles
// earlier or later
task automatic spy_both_trial(int goal, bit later, int offset, inout int estimate[2],
                              output int miss);
  tb_spy_capture cap;
  bit [31:0] target;
  bit frozen;
  bit err;
  int beats;
  int charge;
  int other;
  int dests[2];
  longint release_dest[2];
  longint ends[2];
  longint goal_end;
  longint other_end;
  longint done_cycle;
  longint check_cycle[2];
  logic [31:0] check_value[2];
  dests[0] = SpyMeetDest;
  dests[1] = SpyCopyMonDest;
  charge = mon_max_event();
  other = 1 - goal;
  foreach (dests[k]) begin
    stall_from[dests[k]]  = cycle;
    stall_until[dests[k]] = MonForever;
  end
  target = spy_meet_next();
  spy_arm(0, target);
  plan_event(target, 0, AllPorts, 8, 8, random_bcid());
  beats = 2 + 2 * int'(NumPorts);
  spy_wait_frozen(1'b0, frozen);
  if (!frozen) end_test("no event frozen");
  cap = new();
  spy_capture_event(cap, 1'b0);
  wait_cycles(20);

  // Release both outputs, and the spy at the planned cycle
  goal_end = cycle + 120 + beats;
  other_end = later ? goal_end + 50 : goal_end - 50;
  release_dest[goal] = goal_end - beats - estimate[goal];
  release_dest[other] = other_end - beats - estimate[other];
  stall_until[dests[goal]] = release_dest[goal];
  stall_until[dests[other]] = release_dest[other];
  if (!later) begin
    spy_read_at(RegSpyCharged, other_end + 12, check_value[0], err, check_cycle[0]);
    spy_read_at(RegMonCharged, other_end + 16, check_value[1], err, check_cycle[1]);
  end
  spy_write_at(RegSpyCtrl, 32'h1 << SpyCtrlRelease, goal_end + offset, err, done_cycle);
  if (err) tb_fail("release write ended with PSLVERR");
  if (later) begin
    spy_read_at(RegSpyCharged, goal_end + 12, check_value[0], err, check_cycle[0]);
    spy_read_at(RegMonCharged, goal_end + 16, check_value[1], err, check_cycle[1]);
  end
  spy_expect_status(32'h1 << SpyStatusFrozen, 32'h0, "after the release");
  spy_wait_emitted(target);
  wait_active = 1'b1;
  while (!spy_copy_last.exists(target)) @(posedge clk);
  wait_active = 1'b0;
  ends[0] = spy_primary_last[target];
  ends[1] = spy_copy_last[target];
  foreach (ends[k]) estimate[k] = int'(ends[k] - release_dest[k]) - beats;
  miss = int'(done_cycle - ends[goal]);
  note($sformatf(
       "release write at %0d, %0d from the %s's last beat, primary ends %0d, copy ends %0d",
       done_cycle,
       miss,
       goal == 0 ? "primary" : "copy",
       ends[0],
       ends[1]
       ));

  // Both charges stay until the last of the three
  foreach (check_cycle[k]) begin
    if (check_cycle[k] > ends[0] + 1 && check_cycle[k] > ends[1] + 1 &&
        check_cycle[k] > done_cycle + 1)
      continue;
    if (check_cycle[k] <= ends[other] && check_cycle[k] <= ends[goal] && check_cycle[k] <= done_cycle)
      continue;
    if (int'(check_value[k]) != charge)
      tb_fail($sformatf(
              "%s reads %0d at %0d, before the last of the two ends and the release, expected %0d",
              k == 0 ? "SPY_CHARGED" : "MON_CHARGED",
              check_value[k],
              check_cycle[k],
              charge
              ));
  end
  spy_compare(cap, 0, target, charge);
  spy_wait_uncharged();
  spy_wait_charge(RegMonCharged, 0, "MON_CHARGED");
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
endtask

task automatic test_spy_release_both();
  int estimate[2];
  int miss;
  int tries;
  bit hits[2][int];
  string name;
  spy_meet_id = 32'd900;
  mon_begin(SpyCopyMonDest, 16 * mon_max_event());
  mon_class(0, 1, 0, PolicyModulo, AllPorts, 1);
  mon_idle_classes(1);
  spy_class_ports[0] = AllPorts;
  spy_max_event[0]   = mon_max_event();
  stop_error_poller();
  estimate = '{0, 0};
  for (int goal = 0; goal < 2; goal++) begin
    for (int offset = -2; offset <= 2; offset++) begin
      for (int later = 0; later < 2; later++) begin
        tries = 0;
        do begin
          spy_both_trial(goal, later != 0, offset, estimate, miss);
          hits[goal][miss] = 1'b1;
          tries++;
        end while (miss != offset && tries < 3);
      end
    end
  end
  for (int goal = 0; goal < 2; goal++) begin
    name = goal == 0 ? "primary" : "copy";
    $display("FIGURE spy_release_both_%s_end_hits %0d target>=1 %s", name, hits[goal].exists(0),
             hits[goal].exists(0) ? "PASS" : "FAIL");
    if (!hits[goal].exists(0)) tb_fail($sformatf("no release write met the %s's last beat", name));
    if (!hits[goal].exists(-1) && !hits[goal].exists(-2))
      tb_fail($sformatf("no release write just before the %s's last beat", name));
    if (!hits[goal].exists(1) && !hits[goal].exists(2))
      tb_fail($sformatf("no release write just after the %s's last beat", name));
  end
  mon_finish();
  mon_check_class(0, mon_primaries_class[0], 0, 0);
  err_poll_enable = 1'b1;
  spy_finish();
endtask

// One RELEASE write near the freeze of an event held behind fillers, with a
// read of SPY_STATUS just ahead of it. Cycles are counted from the rise of
// irq_o, with only the SPY_FROZEN cause enabled.
task automatic spy_freeze_trial(int aim, inout int lead, output int write_at, output int read_at,
                                output bit read_frozen, output bit stayed);
  tb_spy_capture cap;
  tb_frag frag;
  bit [31:0] target;
  bit err;
  longint release_stall;
  longint planned;
  longint read_cycle;
  longint write_cycle;
  longint rise;
  logic [31:0] status;
  logic [31:0] value;
  stall_from[SpyMeetDest]  = cycle;
  stall_until[SpyMeetDest] = MonForever;
  for (int f = 0; f < int'(MonTakenAhead) + 2; f++) begin
    frag = plan_fragment(0, spy_meet_next(), SpyFillerClass, random_bcid(), 0);
  end
  target = spy_meet_next();
  plan_event(target, 0, AllPorts, 4, 12, random_bcid());
  wait_links_idle();
  wait_cycles(100);
  spy_arm(0, target);
  spy_expect_status(32'h3, 32'h1, "armed with the target held back");

  // Release the output, then the read and the write at the planned cycles
  release_stall = cycle + 30;
  stall_until[SpyMeetDest] = release_stall;
  planned = release_stall + lead + aim;
  spy_read_at(RegSpyStatus, planned - 3, status, err, read_cycle);
  spy_write_at(RegSpyCtrl, 32'h1 << SpyCtrlRelease, planned, err, write_cycle);
  if (err) tb_fail("release write ended with PSLVERR");
  wait_active = 1'b1;
  while (spy_irq_rise < release_stall && cycle < release_stall + SpyChargeBound) @(posedge clk);
  wait_active = 1'b0;
  rise = spy_irq_rise;
  if (rise < release_stall) begin
    tb_fail("no SPY_FROZEN interrupt after the output was released");
    rise = write_cycle;
  end
  spy_wait_emitted(target);
  wait_cycles(100);
  reg_read(RegSpyStatus, value);
  stayed = value[SpyStatusFrozen];
  write_at = int'(write_cycle - rise);
  read_at = int'(read_cycle - rise);
  read_frozen = status[SpyStatusFrozen];
  lead += aim - write_at;
  note($sformatf(
       "target 0x%08h: interrupt at %0d, FROZEN read %0b at %0d, release written at %0d, %s",
       target,
       rise,
       read_frozen,
       read_at,
       write_at,
       stayed ? "still frozen" : "released"
       ));
  mon_expect(RegSpyEventId, target, "SPY_EVENT_ID after the trial");
  if (value[SpyStatusArmed]) tb_fail("still armed after the freeze");

  // An ignored release leaves the event frozen and readable for the next one
  if (stayed) begin
    cap = new();
    spy_capture_event(cap, 1'b0);
    spy_compare(cap, 0, target, spy_max_event[0]);
    spy_release(cap);
  end
  spy_write(RegIrqStatus, 32'h1 << IrqSpyFrozen);
  spy_wait_uncharged();
  wait_drained();
  mon_expect(RegFreeCells, NumCells, "FREE_CELLS after the trial");
endtask

task automatic test_spy_release_freeze();
  localparam int First = -5;
  localparam int Last = 5;
  int lead;
  int reach;
  int trials;
  int write_at;
  int read_at;
  bit read_frozen;
  bit stayed;
  int writes[$];
  bit outcomes[$];
  int clear_last;
  int set_first;
  int met;
  int missing;
  bit covered[int];
  spy_meet_id = 32'd1000;
  spy_class(0, 1, 0, PolicyModulo, AllPorts, SpySmallShare);
  spy_idle_classes(1);
  spy_class(SpyFillerClass, 1, 0, PolicyModulo, 32'h1, 1);
  cfg_write(AddrIrqEnable, 32'h1 << IrqSpyFrozen);
  stop_error_poller();

  // Steer the release write over the cycles around the interrupt
  lead = 10;
  reach = First;
  trials = 0;
  clear_last = -1000;
  set_first = 1000;
  while (reach <= Last && trials < 3 * (Last - First + 1)) begin
    spy_freeze_trial(reach, lead, write_at, read_at, read_frozen, stayed);
    trials++;
    writes.push_back(write_at);
    outcomes.push_back(stayed);
    if (read_frozen && read_at < set_first) set_first = read_at;
    if (!read_frozen && read_at > clear_last) clear_last = read_at;
    covered[write_at] = 1'b1;
    while (reach <= Last && covered.exists(reach)) reach++;
  end
  missing = 0;
  for (int k = First; k <= Last; k++) if (!covered.exists(k)) missing++;
  if (missing != 0)
    tb_fail($sformatf(
            "%0d cycles of %0d to %0d not reached in %0d trials", missing, First, Last, trials));

  // FROZEN as read decides each release: ignored while clear, taken once set
  note($sformatf(
       "FROZEN read clear up to %0d and set from %0d cycles from the interrupt",
       clear_last,
       set_first
       ));
  if (clear_last >= set_first)
    tb_fail($sformatf("FROZEN read clear at %0d but set at %0d", clear_last, set_first));
  if (set_first != clear_last + 1)
    tb_fail($sformatf(
            "the reads did not find the first cycle of FROZEN (clear to %0d, set from %0d)",
            clear_last,
            set_first
            ));
  met = 0;
  foreach (writes[i]) begin
    if (!outcomes[i] && writes[i] <= clear_last)
      tb_fail($sformatf(
              "release written at %0d, with FROZEN still clear, ended the freeze", writes[i]));
    if (outcomes[i] && writes[i] >= set_first)
      tb_fail($sformatf("release written at %0d, with FROZEN set, was ignored", writes[i]));
    if (writes[i] == set_first - 1) met++;
  end
  $display("FIGURE spy_release_meets_freeze_hits %0d target>=1 %s", met,
           met >= 1 ? "PASS" : "FAIL");
  if (met == 0) tb_fail("no release write met the freeze");
  err_poll_enable = 1'b1;
  spy_finish();
endtask

// Freeze with the reset configuration, where every class is lossless and half
// the buffer is reserved, so the shared pool holds four of the largest events
task automatic test_spy_reset_config();
  localparam int Events = 8;
  bit [31:0] base;
  note("reset configuration, spy armed on class 0");
  cfg_write(AddrIrqEnable, 32'h1 << IrqSpyFrozen);
  spy_class_ports[0] = AllPorts;
  spy_max_event[0] = int'(FragMaxCellsReset) * $countones(AllPorts);
  base = 32'd100;
  spy_arm(1, 32'd0);
  for (int e = 0; e < Events; e++) begin
    plan_event(base + 32'(e), 0, AllPorts, 0, int'(SpyShare * CellWords), random_bcid());
  end
  spy_round(1, 32'd0, 1'b1, 1'b1);

  // Misses before the freeze are allowed, because open events hold shared cells
  spy_finish(-1);
endtask
