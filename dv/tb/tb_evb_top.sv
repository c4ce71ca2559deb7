// Event builder top-level testbench

`include "evb_assert.svh"

module tb_evb_top;
  import evb_pkg::*;
  import evb_tb_pkg::*;

  `include "evb_model_dpi.svh"

  localparam int unsigned MaxErrors = 40;
  localparam longint DefaultMaxCycles = 2_000_000;
  localparam int unsigned ProgressInterval = 50_000;
  localparam int unsigned TimeoutSlack = 300;
  localparam int unsigned OpenSlack = 12;
  localparam int unsigned LatencyTarget = 24;
  localparam int unsigned ShortestTimeout = 600;
  localparam int unsigned NumGlobalStats = 10;
  localparam int unsigned HeaderWord2 = 2;

  // Give up on an access a little past the wait limit, so that its length is reported
  localparam int unsigned ApbGiveUp = SpyWaitLimit + 16;

  // DUT ports
  logic clk;
  logic rst_n;
  word_t [NumPorts-1:0] frag_tdata;
  port_mask_t frag_tvalid;
  port_mask_t frag_tlast;
  port_mask_t frag_tready;
  logic [TrigW-1:0] trig_tdata;
  logic trig_tvalid;
  logic trig_tready;
  beat_t [NumDests-1:0] evt_tdata;
  beat_keep_t [NumDests-1:0] evt_tkeep;
  logic [NumDests-1:0] evt_tlast;
  logic [NumDests-1:0] evt_tvalid;
  logic [NumDests-1:0] evt_tready;
  logic busy;
  busy_mask_t busy_cause;
  logic [ApbAddrW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  evb_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .frag_tdata_i(frag_tdata),
      .frag_tvalid_i(frag_tvalid),
      .frag_tlast_i(frag_tlast),
      .frag_tready_o(frag_tready),
      .trig_tdata_i(trig_tdata),
      .trig_tvalid_i(trig_tvalid),
      .trig_tready_o(trig_tready),
      .evt_tdata_o(evt_tdata),
      .evt_tkeep_o(evt_tkeep),
      .evt_tlast_o(evt_tlast),
      .evt_tvalid_o(evt_tvalid),
      .evt_tready_i(evt_tready),
      .busy_o(busy),
      .busy_cause_o(busy_cause),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  // Test settings
  string test_name;
  bit test_known[string];
  int unsigned seed;
  tb_rng rng;
  longint max_cycles;
  int errors;
  bit finishing;
  bit verbose;

  // Time, counted in rising edges and advanced at the falling edge
  longint cycle;

  // Link models
  tb_link links[NumPorts];
  int plan_gap_max;
  int plan_bubble;
  int plan_accept_delay_max;
  bit plan_no_bubbles_in_header;

  // Trigger model
  accept_t accept_queue[$];
  longint accept_sent[int];
  int accept_next;
  int trig_gap;
  int accept_latency;
  logic [255:0] busy_history;
  longint last_accept_cycle;
  bit trig_holding;
  bit trig_ignore_busy;

  // Destination ready policy
  int ready_percent[NumDests];
  longint stall_from[NumDests];
  longint stall_until[NumDests];

  // Output monitors
  int event_words[NumDests][MaxEventWords];
  int event_keep[NumDests][MaxEventBeats];
  int event_beats[NumDests];
  longint event_first[NumDests];
  longint offer_first[NumDests];
  bit offer_open[NumDests];
  longint events_out;
  longint events_out_dest[NumDests];
  longint beats_out_dest[NumDests];
  longint payload_bytes_dest[NumDests];
  longint first_beat_dest[NumDests];
  longint last_beat_dest[NumDests];
  int emitted[bit [31:0]];
  bit emitted_partial[bit [31:0]];
  longint emitted_cycle[bit [31:0]];
  longint last_tlast[bit [31:0]];
  logic [15:0] emitted_received[bit [31:0]];
  int emitted_dest[bit [31:0]];
  longint emitted_serial[bit [31:0]];

  // Monitoring copies and monitored primaries, counted apart from the events
  int copies_out_dest[NumDests];
  int copies_out_class[NumClasses];
  int monitored_out_class[NumClasses];
  bit [31:0] copy_ids[$];

  // Figures
  bit latency_enable;
  longint latency_max;
  longint latency_events;
  bit duty_enable;
  longint duty_cycles;
  longint duty_ready;
  longint timeout_late_max;
  longint timeout_late_min;
  longint timeout_checked;
  bit timeout_check_enable;

  // Input counters
  longint frags_in;
  longint frags_in_port[NumPorts];
  longint accepts_in;
  longint records_seen;
  longint records_type[16];
  tb_record_t record_log[$];

  // Compare the out-of-order counters at the end, in the tests of ID order
  bit stats_out_of_order;

  // Compare IRQ_STATUS with the model at the end
  bit check_irq_at_finish;

  // RAM macro models, registered by their bound fault modules
  localparam int RamOpSearch = 0;
  localparam int RamOpRead = 1;
  localparam int RamOpFlip = 2;
  typedef struct {
    int slot;
    int row;
    int offset;
  } ram_hit_t;
  string ram_name[$];
  int ram_depth[$];
  int ram_width[$];
  event ram_request;
  int ram_op;
  int ram_target;
  int ram_row;
  int ram_bit;
  logic [31:0] ram_pattern;
  logic [255:0] ram_value;
  ram_hit_t ram_hits[$];

  // Start of the tready-low run of each port, -1 while it is high
  longint stall_start[NumPorts];

  // Watchdog
  longint last_progress;
  bit wait_active;
  longint watchdog_bound;
  int shadow_timeout[NumClasses];
  int shadow_orphan_wait;

  // Reset tracking
  int edges_since_release;
  int reset_edges;
  longint origin_cycle;
  bit check_first_cycle;
  bit first_cycle_ok;

  // Register port
  bit apb_locked;
  bit apb_request;
  bit apb_request_write;
  logic [ApbAddrW-1:0] apb_request_addr;
  logic [31:0] apb_request_data;
  logic [3:0] apb_request_strb;
  longint apb_request_start;
  int apb_phase;
  int apb_access_cycles;
  bit apb_done;
  bit apb_aborted;
  bit apb_result_ready;
  bit apb_result_err;
  logic [31:0] apb_result_data;
  longint apb_done_cycle;

  // Access that follows the current one with no idle cycle between them
  bit apb_chain;
  bit apb_chain_write;
  logic [ApbAddrW-1:0] apb_chain_addr;
  logic [31:0] apb_chain_data;
  logic [31:0] apb_chain_first_data;
  bit apb_chain_first_err;
  longint apb_chain_first_cycle;

  // Access phases of the spy's reads that may wait
  longint spy_access_longest;
  logic [ApbAddrW-1:0] spy_access_longest_addr;
  longint spy_access_count;
  int apb_wait_count;
  int apb_last_access_cycles;

  // FROZEN as last reported to the model, and resets the spy tests made
  bit spy_frozen_seen;
  longint spy_frozen_resets;
  longint spy_armed_resets;

  // Drained cycles for the configuration load
  longint drained_seen;
  longint input_last;
  bit load_due;
  longint load_after;
  logic [31:0] first_access_value;
  bit err_poll_enable;
  int err_poll_gap;
  longint err_next_poll;
  bit err_poll_busy;

  // Buffers handed to the model
  int frag_buffer[MaxFragWords];
  int event_buffer[MaxEventWords];
  int keep_buffer[MaxEventBeats];

  // Clock and time
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

  // Stop on a failure
  // Count a failure and go on, so that the summary is still printed. The
  // simulator error is raised once at the end, because Verilator stops at the
  // first one.
  function automatic void tb_fail(string message);
    errors++;
    $display("[%0d] %s: ERROR %s", cycle, test_name, message);
    if (errors >= MaxErrors && !finishing) end_test("stopped early");
  endfunction

  // Figure misses
  int figure_misses;
  string figure_missed;

  // Keep string choices out of the conditional operator, which Verilator
  // pads to the longer literal.
  function automatic void end_test(string reason);
    string suffix;
    finishing = 1'b1;
    suffix = "";
    if (reason != "") suffix = {" (", reason, ")"};
    if (spy_access_count > 0) begin
      $display("FIGURE spy_longest_access_cycles %0d target<=%0d %s", spy_access_longest,
               SpyWaitLimit, spy_access_longest <= SpyWaitLimit ? "PASS" : "FAIL");
      note($sformatf(
           "%0d spy reads that may wait, the longest %0d access cycles at 0x%03h",
           spy_access_count,
           spy_access_longest,
           spy_access_longest_addr
           ));
    end
    $display(
        "SUMMARY test=%s seed=%0d cycles=%0d fragments=%0d accepts=%0d events=%0d records=%0d errors=%0d%s",
        test_name, seed, cycle, frags_in, accepts_in, events_out, records_seen, errors, suffix);
    if (figure_misses == 0) figure_missed = "-";
    $display("MISSES figures=%0d names=%s", figure_misses, figure_missed);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%s failed with %0d errors", test_name, errors);
    end
    $finish;
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic bit links_idle();
    foreach (links[p]) begin
      if (!links[p].idle()) return 1'b0;
    end
    return accept_queue.size() == 0 && !trig_holding;
  endfunction

  function automatic longint max_timeout();
    longint value;
    value = 0;
    foreach (shadow_timeout[c]) begin
      if (shadow_timeout[c] > value) value = shadow_timeout[c];
    end
    return value;
  endfunction

  // Structure of one emitted event
  function automatic void check_event_format(int dest, int beats);
    bit [15:0] received;
    bit [15:0] seen;
    int position;
    int last_port;
    int trailer;
    bit [31:0] crc;
    bit [31:0] header;
    int stored;
    int payload_beats;
    int port;
    int tail;
    bit [31:0] keep_expected;
    string where;

    where = $sformatf("dest %0d event 0x%08h", dest, event_words[dest][1]);
    if (beats < 2) begin
      tb_fail($sformatf("%s has %0d beats", where, beats));
      return;
    end
    // A copy names the destination of its primary and is always monitored
    header = event_words[dest][0];
    if (header[31:16] != EventMarker || header[15:8] != FormatVersion || header[7:6] != 2'b00 ||
        (!header[4] && int'(header[3:2]) != dest) || (header[4] && !header[5])) begin
      tb_fail($sformatf("%s: bad event header word 0x%08h", where, header));
    end
    for (int k = 5; k < 8; k++) begin
      if (event_words[dest][k] != 0)
        tb_fail($sformatf("%s: event header word %0d not zero", where, k));
    end
    received = event_words[dest][3][15:0];
    seen = '0;
    last_port = -1;
    trailer = beats - 1;
    position = 1;
    while (position < trailer) begin
      header = event_words[dest][8*position];
      if (header[31:16] != FragHeaderMarker) begin
        tb_fail($sformatf("%s: beat %0d is no fragment header (0x%08h)", where, position, header));
        break;
      end
      port = int'(header[7:0]);
      if (port <= last_port || port >= 16 || !received[port]) begin
        tb_fail($sformatf(
                "%s: fragment of port %0d out of order or not in mask 0x%04h", where, port, received
                ));
      end else begin
        seen[port] = 1'b1;
      end
      last_port = port;
      if (event_keep[dest][position] != -1) tb_fail($sformatf("%s: header keep", where));
      stored = int'(event_words[dest][8*position+1][28:16]);
      payload_beats = (stored + 7) / 8;
      for (int b = 1; b <= payload_beats; b++) begin
        tail = stored - 8 * (b - 1);
        if (tail >= 8) keep_expected = 32'hFFFF_FFFF;
        else keep_expected = (32'h1 << (4 * tail)) - 1;
        if (position + b >= trailer) break;
        if (event_keep[dest][position+b] != keep_expected) begin
          tb_fail($sformatf(
                  "%s: payload beat %0d keep 0x%08h, expected 0x%08h",
                  where,
                  position + b,
                  event_keep[dest][position+b],
                  keep_expected
                  ));
        end
        for (int k = tail; k < 8; k++) begin
          if (event_words[dest][8*(position+b)+k] != 0) begin
            tb_fail($sformatf(
                    "%s: unused payload word %0d of beat %0d not zero", where, k, position + b));
          end
        end
      end
      position += 1 + payload_beats;
    end
    if (position != trailer) tb_fail($sformatf("%s: fragment beats overrun the trailer", where));
    if (seen != received)
      tb_fail($sformatf("%s: ports 0x%04h seen, mask 0x%04h", where, seen, received));

    // Trailer
    header = event_words[dest][8*trailer];
    if (header[31:16] != TrailerMarker) tb_fail($sformatf("%s: bad trailer 0x%08h", where, header));
    if (event_keep[dest][trailer] != -1) tb_fail($sformatf("%s: trailer keep", where));
    if (event_words[dest][8*trailer+2] != trailer) begin
      tb_fail(
          $sformatf(
          "%s: trailer counts %0d beats, saw %0d", where, event_words[dest][8*trailer+2], trailer));
    end
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 8 * trailer; i++) crc = crc32_word(crc, event_words[dest][i]);
    crc = ~crc;
    if (event_words[dest][8*trailer+3] != crc) begin
      tb_fail($sformatf(
              "%s: event CRC 0x%08h, computed 0x%08h", where, event_words[dest][8*trailer+3], crc));
    end
    if (event_words[dest][8*trailer+1][4] != event_words[dest][4][4]) begin
      tb_fail($sformatf("%s: partial flag differs between header and trailer", where));
    end
  endfunction

  // Hand one event to the model
  function automatic void finish_event(int dest);
    int beats;
    bit [31:0] event_id;
    int status;
    longint latency;
    bit copy;
    int cls;

    beats = event_beats[dest];
    event_id = event_words[dest][1];
    copy = event_words[dest][0][4];
    cls = int'(event_words[dest][0][1:0]);
    if (verbose) begin
      note($sformatf(
           "event 0x%08h on dest %0d: %0d beats, ports %04h of %04h, partial %0b, copy %0b",
           event_id,
           dest,
           beats,
           event_words[dest][3][15:0],
           event_words[dest][3][31:16],
           event_words[dest][4][4],
           copy
           ));
    end
    check_event_format(dest, beats);
    for (int i = 0; i < 8 * beats; i++) event_buffer[i] = event_words[dest][i];
    for (int b = 0; b < beats; b++) keep_buffer[b] = event_keep[dest][b];
    status = evb_model_event(dest, event_buffer, keep_buffer, beats, offer_first[dest], cycle);
    if (status != 0) begin
      tb_fail($sformatf(
              "model refused event 0x%08h on dest %0d: %s", event_id, dest, evb_model_message()));
    end

    // Count the bytes on the wire, copies included
    for (int b = 0; b < beats; b++) begin
      if (event_words[dest][8*b][31:16] == FragHeaderMarker) begin
        payload_bytes_dest[dest] += 4 * longint'(event_words[dest][8*b+1][28:16]);
      end
    end

    // Count a copy apart, because it does not send its event
    if (copy) begin
      copies_out_dest[dest]++;
      copies_out_class[cls]++;
      copy_ids.push_back(event_id);
      return;
    end
    if (event_words[dest][0][5]) monitored_out_class[cls]++;

    // Count the primary
    events_out++;
    events_out_dest[dest]++;
    if (emitted.exists(event_id)) emitted[event_id]++;
    else emitted[event_id] = 1;
    emitted_partial[event_id] = event_words[dest][4][4];
    emitted_cycle[event_id] = event_first[dest];
    emitted_received[event_id] = event_words[dest][3][15:0];
    emitted_dest[event_id] = dest;
    emitted_serial[event_id] = events_out;

    // Latency from the last trailer word in
    if (latency_enable && last_tlast.exists(event_id) && !event_words[dest][4][4]) begin
      latency = event_first[dest] - last_tlast[event_id];
      latency_events++;
      if (latency > latency_max) latency_max = latency;
    end

    // Window of a forwarded partial event
    if (timeout_check_enable && event_words[dest][4][4]) begin
      check_timeout_close(event_id, cls, event_first[dest], 0);
    end
  endfunction

  // Close of a timed-out event against its deadline
  function automatic void check_timeout_close(bit [31:0] event_id, int cls, longint seen_cycle,
                                              bit exact);
    longint deadline;
    longint late;
    deadline = evb_model_event_deadline(event_id, cls);
    if (deadline < 0) begin
      tb_fail($sformatf("no deadline known for timed-out event 0x%08h class %0d", event_id, cls));
      return;
    end
    late = seen_cycle - deadline;
    if (late < 0) begin
      tb_fail($sformatf(
              "event 0x%08h closed at %0d, %0d cycles before its deadline %0d",
              event_id,
              seen_cycle,
              -late,
              deadline
              ));
    end
    if (exact) begin
      timeout_checked++;
      if (late > timeout_late_max) timeout_late_max = late;
      if (late < timeout_late_min) timeout_late_min = late;
      if (late > TimeoutSlack + OpenSlack) begin
        tb_fail($sformatf(
                "event 0x%08h closed %0d cycles after its deadline %0d", event_id, late, deadline));
      end
    end
  endfunction

  function automatic bit spy_wait_address(logic [ApbAddrW-1:0] addr);
    return addr == RegSpyFragLen || addr == RegSpyFragInfo || addr == RegSpyData;
  endfunction

  // Length of one access phase against the wait limit
  function automatic void check_access_length(logic [ApbAddrW-1:0] addr, bit write,
                                              int access_cycles, logic ready, logic error);
    if (!ready) begin
      tb_fail($sformatf(
              "APB access to 0x%03h has no pready after %0d access cycles", addr, access_cycles));
      return;
    end
    if (access_cycles > int'(SpyWaitLimit)) begin
      tb_fail($sformatf(
              "APB access to 0x%03h took %0d access cycles, above the wait limit %0d",
              addr,
              access_cycles,
              SpyWaitLimit
              ));
    end
    if (write || !spy_wait_address(addr)) return;
    spy_access_count++;
    if (access_cycles > spy_access_longest) begin
      spy_access_longest = access_cycles;
      spy_access_longest_addr = addr;
    end

    // A working block never reaches the limit
    if (error && access_cycles >= int'(SpyWaitLimit)) begin
      tb_fail($sformatf(
              "spy read of 0x%03h ended with PSLVERR at the wait limit, after %0d cycles",
              addr,
              access_cycles
              ));
    end
  endfunction

  // Cycle, stimulus and monitors
  always @(posedge clk) begin
    port_mask_t next_valid;
    port_mask_t next_last;
    word_t [NumPorts-1:0] next_data;
    logic [NumDests-1:0] next_ready;
    tb_link link;
    tb_frag frag;
    bit progress;
    bit eligible;
    int count;
    longint next_edge;

    next_edge = cycle + 1;
    progress  = 1'b0;
    busy_history <= {busy_history[254:0], busy};

    if (!rst_n) begin
      // Drop everything in flight. A reset that starts at time zero has no
      // falling edge, so the first edge in reset is not checked.
      edges_since_release = 0;
      if (reset_edges < 1000) reset_edges++;
      if (reset_edges > 1 &&
          (frag_tready != '0 || trig_tready || evt_tvalid != '0 || pready || irq || !busy)) begin
        tb_fail($sformatf(
                "outputs not in their reset state while rst_ni is low: %h %b %h %b %b %b",
                frag_tready,
                trig_tready,
                evt_tvalid,
                pready,
                irq,
                busy
                ));
      end
      foreach (links[p]) links[p].abort();
      foreach (event_beats[d]) event_beats[d] = 0;
      foreach (offer_open[d]) offer_open[d] = 1'b0;
      trig_holding = 1'b0;
      frag_tvalid <= '0;
      frag_tlast <= '0;
      trig_tvalid <= 1'b0;
      psel <= 1'b0;
      penable <= 1'b0;
      if (apb_phase != 0) begin
        apb_phase = 0;
        apb_request = 1'b0;
        apb_chain = 1'b0;
        apb_aborted = 1'b1;
        apb_done = 1'b1;
      end
      drained_seen = -1;
      load_due = 1'b0;
      spy_frozen_seen = 1'b0;
      last_progress = cycle;
      foreach (stall_start[p]) stall_start[p] = -1;
    end else begin
      reset_edges = 0;
      if (edges_since_release < 1000) edges_since_release++;
      if (edges_since_release <= 2) begin
        if (frag_tready != '0 || trig_tready || evt_tvalid != '0 || pready || irq || !busy) begin
          tb_fail($sformatf(
                  "outputs left their reset state %0d edges after the release", edges_since_release
                  ));
        end
      end
      if (edges_since_release == 3) begin
        origin_cycle = cycle;
        if (check_first_cycle) begin
          first_cycle_ok = (frag_tvalid & frag_tready) == frag_tvalid && frag_tvalid != '0 &&
              trig_tvalid && trig_tready && psel && !penable;
          if (!first_cycle_ok) begin
            tb_fail($sformatf(
                    {
                      "first cycle after reset: valid 0x%04h ready 0x%04h, trigger %0b/%0b, ",
                      "APB setup %0b"
                    },
                    frag_tvalid,
                    frag_tready,
                    trig_tvalid,
                    trig_tready,
                    psel
                    ));
          end
        end
      end

      // Report the first drained cycle after a shadowed write
      if (load_due && drained_seen >= 0 && input_last < drained_seen && cycle > load_after) begin
        evb_model_drained(drained_seen > load_after ? drained_seen : load_after + 1);
        load_due = 1'b0;
      end

      // Register port phases, held back while the outputs are in reset
      case (apb_phase)
        0: begin
          if (apb_request && edges_since_release >= 2 && cycle >= apb_request_start) begin
            psel <= 1'b1;
            penable <= 1'b0;
            pwrite <= apb_request_write;
            paddr <= apb_request_addr;
            pwdata <= apb_request_write ? apb_request_data : '0;
            pstrb <= apb_request_write ? apb_request_strb : 4'b0;
            pprot <= 3'b0;
            apb_phase = 1;
          end
        end
        1: begin
          penable <= 1'b1;
          apb_access_cycles = 0;
          apb_phase = 2;
        end
        default: begin
          apb_access_cycles++;
          if (pready || apb_access_cycles >= int'(ApbGiveUp)) begin
            apb_result_data = prdata;
            apb_result_err = pslverr;
            apb_result_ready = pready;
            apb_aborted = 1'b0;
            apb_done_cycle = cycle;
            apb_last_access_cycles = apb_access_cycles;
            check_access_length(apb_request_addr, apb_request_write, apb_access_cycles, pready,
                                pslverr);

            // Hand every completed read to the model
            if (pready && !apb_request_write) begin
              evb_model_reg_read(int'(apb_request_addr), prdata, int'(pslverr));
              if (apb_request_addr == RegSpyStatus && !pslverr &&
                  prdata[SpyStatusFrozen] != spy_frozen_seen) begin
                spy_frozen_seen = prdata[SpyStatusFrozen];
                evb_model_spy_frozen(int'(spy_frozen_seen));
              end
            end

            // Report a write ahead of the transfers of its cycle
            if (apb_request_write && evb_model_reg_write(
                    int'(apb_request_addr),
                    apb_request_data,
                    int'(apb_request_strb),
                    int'(!pslverr),
                    cycle
                ) != 0) begin
              drained_seen = cycle;
              load_due = 1'b1;
              load_after = cycle;
            end

            // Take DRAINED only well after the last input, because it may lag
            if (!apb_request_write && apb_request_addr == RegStatus && prdata[StatusDrained] &&
                input_last < cycle - 2) begin
              drained_seen = cycle;
            end
            if (apb_chain) begin
              // Keep psel high and start the chained access with its setup phase
              apb_chain = 1'b0;
              apb_chain_first_data = prdata;
              apb_chain_first_err = pslverr;
              apb_chain_first_cycle = cycle;
              apb_request_write = apb_chain_write;
              apb_request_addr = apb_chain_addr;
              apb_request_data = apb_chain_data;
              apb_request_strb = apb_chain_write ? 4'hF : 4'h0;
              penable <= 1'b0;
              pwrite  <= apb_chain_write;
              paddr   <= apb_chain_addr;
              pwdata  <= apb_chain_write ? apb_chain_data : '0;
              pstrb   <= apb_chain_write ? 4'hF : 4'h0;
              apb_phase = 1;
            end else begin
              psel <= 1'b0;
              penable <= 1'b0;
              apb_phase = 0;
              apb_request = 1'b0;
              apb_done = 1'b1;
            end
          end
        end
      endcase

      // Fragment transfers
      for (int p = 0; p < NumPorts; p++) begin
        link = links[p];
        if (frag_tvalid[p] && frag_tready[p]) begin
          progress = 1'b1;
          input_last = cycle;
          frag = link.current;
          if (frag == null) begin
            tb_fail($sformatf("port %0d transferred with no fragment", p));
          end else begin
            if (link.index == 0) link.first_cycle = cycle;
            if (link.index == HeaderWord2) evb_model_fragment_header(p, cycle);
            link.index++;
            if (frag_tlast[p]) begin
              count = frag.words.size();
              for (int i = 0; i < count; i++) frag_buffer[i] = frag.words[i];
              evb_model_fragment(p, frag_buffer, count, link.first_cycle, cycle);
              frags_in++;
              frags_in_port[p]++;
              if (!last_tlast.exists(frag.event_id) || last_tlast[frag.event_id] < cycle) begin
                last_tlast[frag.event_id] = cycle;
              end
              link.current = null;
              link.index = 0;
              link.last_end = cycle;
              link.sent++;
            end
          end
        end
      end

      // Trigger transfer
      if (trig_tvalid && trig_tready && accept_queue.size() == 0) begin
        tb_fail("trigger transferred with no accept queued");
      end else if (trig_tvalid && trig_tready) begin
        progress = 1'b1;
        input_last = cycle;
        accept_sent[accept_queue[0].index] = cycle;
        evb_model_accept(accept_queue[0].word, cycle);
        void'(accept_queue.pop_front());
        trig_holding = 1'b0;
        accepts_in++;
        last_accept_cycle = cycle;
      end

      // Event beats, and the cycle each event was first offered, which the
      // model takes as the latest cycle of its close
      for (int d = 0; d < NumDests; d++) begin
        if (evt_tvalid[d] && !offer_open[d]) begin
          offer_open[d]  = 1'b1;
          offer_first[d] = cycle;
        end
        if (evt_tvalid[d] && evt_tready[d] && evt_tlast[d]) offer_open[d] = 1'b0;
        if (evt_tvalid[d] && evt_tready[d]) begin
          progress = 1'b1;
          if (event_beats[d] == 0) event_first[d] = cycle;
          if (first_beat_dest[d] < 0) first_beat_dest[d] = cycle;
          last_beat_dest[d] = cycle;
          beats_out_dest[d]++;
          if (event_beats[d] >= int'(MaxEventBeats)) begin
            tb_fail($sformatf("dest %0d event longer than %0d beats", d, MaxEventBeats));
            event_beats[d] = 0;
          end
          for (int k = 0; k < 8; k++) begin
            event_words[d][8*event_beats[d]+k] = evt_tdata[d][32*k+:32];
          end
          event_keep[d][event_beats[d]] = evt_tkeep[d];
          event_beats[d]++;
          if (evt_tlast[d]) begin
            finish_event(d);
            event_beats[d] = 0;
          end
        end
      end

      // Report each run of cycles with tready low to the model
      if (edges_since_release > 2) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (!frag_tready[p] && stall_start[p] < 0) begin
            stall_start[p] = cycle;
          end else if (frag_tready[p] && stall_start[p] >= 0) begin
            evb_model_port_stall(p, stall_start[p], cycle - 1);
            stall_start[p] = -1;
          end
        end
      end

      // Input duty
      if (duty_enable) begin
        duty_cycles++;
        duty_ready += $countones(frag_tready);
      end

      // Fragment drive for the next cycle
      next_valid = frag_tvalid;
      next_last  = frag_tlast;
      next_data  = frag_tdata;
      for (int p = 0; p < NumPorts; p++) begin
        link = links[p];
        if (frag_tvalid[p] && !frag_tready[p]) continue;
        if (link.current == null && link.frags.size() > 0) begin
          frag = link.frags[0];
          eligible = next_edge >= frag.not_before && next_edge > link.last_end + frag.gap;
          if (frag.accept_index >= 0) begin
            eligible &= accept_sent.exists(frag.accept_index) &&
                next_edge >= accept_sent[frag.accept_index] + frag.accept_delay;
          end
          if (eligible) begin
            link.current = link.frags.pop_front();
            link.index   = 0;
          end
        end
        frag = link.current;
        if (frag != null && link.index < frag.words.size() &&
            !(frag.bubble_percent > 0 && rng.chance(
                frag.bubble_percent
            ) && !(plan_no_bubbles_in_header && link.index < 3))) begin
          next_valid[p] = 1'b1;
          next_data[p]  = frag.words[link.index];
          next_last[p]  = link.index == frag.words.size() - 1;
        end else begin
          next_valid[p] = 1'b0;
          next_last[p]  = 1'b0;
        end
      end
      frag_tvalid <= next_valid;
      frag_tlast  <= next_last;
      frag_tdata  <= next_data;

      // Accept drive, paused while the delayed BUSY is high
      if (!(trig_tvalid && !trig_tready)) begin
        if (accept_queue.size() > 0 && next_edge >= last_accept_cycle + trig_gap &&
            next_edge >= accept_queue[0].not_before &&
            (trig_ignore_busy || !(accept_latency == 0 ? busy : busy_history[accept_latency-1]))) begin
          trig_tvalid <= 1'b1;
          trig_tdata  <= accept_queue[0].word;
          trig_holding = 1'b1;
        end else begin
          trig_tvalid <= 1'b0;
        end
      end
    end

    // Destination ready
    for (int d = 0; d < NumDests; d++) begin
      if (next_edge >= stall_from[d] && next_edge < stall_until[d]) next_ready[d] = 1'b0;
      else if (ready_percent[d] >= 100) next_ready[d] = 1'b1;
      else next_ready[d] = rng.chance(ready_percent[d]);
    end
    evt_tready <= next_ready;

    // Watchdog
    if (progress) last_progress = cycle;
    if (!finishing && rst_n && (!links_idle() || wait_active) &&
        cycle - last_progress > watchdog_bound) begin
      tb_fail($sformatf("watchdog: no progress for %0d cycles with traffic pending", watchdog_bound
              ));
      end_test("watchdog");
    end
    if (!finishing && cycle >= max_cycles) begin
      tb_fail($sformatf("cycle limit %0d reached", max_cycles));
      end_test("cycle limit");
    end
    if (cycle % ProgressInterval == 0 && cycle > 0) begin
      note($sformatf(
           "fragments in %0d, accepts %0d, events out %0d, records %0d",
           frags_in,
           accepts_in,
           events_out,
           records_seen
           ));
    end
  end

  // Register port
  task automatic apb_lock();
    while (apb_locked) @(posedge clk);
    apb_locked = 1'b1;
  endtask

  // Post one access to the register port driver in the cycle process and
  // wait for it. Verilator resumes a waiting task after the design has
  // updated, so every port signal is sampled in the cycle process instead.
  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    apb_lock();
    apb_request_write = write;
    apb_request_addr = addr;
    apb_request_data = wdata;
    apb_request_strb = strb;
    apb_request_start = cycle + 1;
    apb_done = 1'b0;
    apb_request = 1'b1;
    while (!apb_done) @(posedge clk);
    rdata = apb_result_data;
    err   = apb_result_err;
    if (apb_aborted) begin
      err = 1'b1;
    end else begin
      if (!apb_result_ready) tb_fail($sformatf("APB access to 0x%03h got no pready", addr));
      if (write) begin
        if (!err) begin
          for (int c = 0; c < NumClasses; c++) begin
            if (addr == RegClassBase + ClassStride * c + ClassTimeout) begin
              shadow_timeout[c] = int'(wdata[25:0]);
            end
          end
          if (addr == RegOrphanWait) shadow_orphan_wait = int'(wdata[15:0]);
          watchdog_bound = max_timeout() + shadow_orphan_wait + 20_000;
        end
      end
    end
    apb_locked = 1'b0;
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
    if (err) tb_fail($sformatf("read of 0x%03h returned PSLVERR", addr));
  endtask

  // Write that must be accepted
  task automatic cfg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    bit err;
    reg_write(addr, data, err);
    if (err) tb_fail($sformatf("write of 0x%08h to 0x%03h rejected", data, addr));
  endtask

  // Read and compare with the model where its value is exact
  task automatic reg_check(input logic [ApbAddrW-1:0] addr, input string name);
    logic [31:0] value;
    int expected;
    int exact;
    int known;
    reg_read(addr, value);
    known = evb_model_reg_expect(int'(addr), expected, exact);
    if (evb_model_check_read(int'(addr), value) != 0) begin
      tb_fail($sformatf(
              "%s (0x%03h) reads 0x%08h, outside the model's range: %s",
              name,
              addr,
              value,
              evb_model_message()
              ));
    end else if (exact != 0 && value != expected) begin
      tb_fail($sformatf(
              "%s (0x%03h) reads 0x%08h, model expects 0x%08h", name, addr, value, expected));
    end else begin
      if (exact != 0) note($sformatf("%s = %0d", name, value));
      else note($sformatf("%s = %0d (not exact in the model)", name, value));
    end
  endtask

  function automatic logic [ApbAddrW-1:0] class_reg(int cls, logic [ApbAddrW-1:0] offset);
    return RegClassBase + ApbAddrW'(ClassStride * cls) + offset;
  endfunction

  function automatic logic [31:0] class_ctrl(bit lossless, bit id_ordered, int policy, bit forward,
                                             int alpha_log2 = 0);
    return {21'b0, 3'(alpha_log2), 3'b0, forward, 2'(policy), id_ordered, lossless};
  endfunction

  task automatic set_class(int cls, logic [31:0] ctrl, logic [31:0] expected, int timeout,
                           int frag_max = int'(FragMaxCellsReset), int reserved = 0,
                           int quantum = int'(QuantumReset));
    cfg_write(class_reg(cls, ClassCtrl), ctrl);
    cfg_write(class_reg(cls, ClassExpected), expected);
    cfg_write(class_reg(cls, ClassTimeout), timeout);
    cfg_write(class_reg(cls, ClassFragMaxCells), frag_max);
    cfg_write(class_reg(cls, ClassReservedCells), reserved);
    cfg_write(class_reg(cls, ClassQuantum), quantum);
  endtask

  // Error records
  function automatic void log_record(logic [31:0] w0, logic [31:0] w1, longint queued);
    tb_record_t record;
    record.kind = int'(w0[3:0]);
    record.cls = int'(w0[5:4]);
    record.port = int'(w0[11:8]);
    record.event_id = w1;
    record.queued = queued;
    record_log.push_back(record);
  endfunction

  task automatic handle_record(logic [31:0] w0, logic [31:0] w1, logic [31:0] w2, logic [31:0] w3,
                               longint seen_cycle);
    int status;
    longint queued;
    records_seen++;
    records_type[w0[3:0]]++;
    note($sformatf(
         "record type %0d class %0d port %0d missing %04h event 0x%08h bcid %0d received %04h cycle %0d",
         w0[3:0],
         w0[5:4],
         w0[11:8],
         w0[31:16],
         w1,
         w2[11:0],
         w2[31:16],
         w3
         ));
    // The record cycle counts from the first cycle after reset.
    queued = origin_cycle + longint'(w3);
    if (queued > seen_cycle) queued = seen_cycle;
    log_record(w0, w1, queued);
    evb_model_record_cycle(queued);
    status = evb_model_error_record(w0, w1, w2, w3);
    if (status != 0) begin
      tb_fail($sformatf(
              "model refused record %08h %08h %08h %08h: %s", w0, w1, w2, w3, evb_model_message()));
    end
    if (timeout_check_enable && (w0[3:0] == ErrTimeoutDiscarded || w0[3:0] == ErrTimeoutForwarded)) begin
      queued = origin_cycle + longint'(w3);
      if (queued > seen_cycle) begin
        note($sformatf(
             "record cycle %0d lies after its read at %0d, using the read", queued, seen_cycle));
        queued = seen_cycle;
      end
      check_timeout_close(w1, int'(w0[5:4]), queued, 1'b1);
    end
  endtask

  task automatic drain_records(output int popped);
    logic [31:0] count;
    logic [31:0] words[4];
    bit err;
    popped = 0;
    reg_read(RegErrCount, count);
    if (count > ErrorQueueDepth) tb_fail($sformatf("ERR_COUNT reads %0d", count));
    for (int i = 0; i < int'(count) && i < int'(ErrorQueueDepth); i++) begin
      for (int k = 0; k < 4; k++) reg_read(RegErrHead + ApbAddrW'(4 * k), words[k]);
      handle_record(words[0], words[1], words[2], words[3], cycle);
      reg_write(RegErrPop, 32'h1, err);
      if (err) tb_fail("ERR_POP write rejected");
      popped++;
    end
  endtask

  // Turn polling off and wait until a drain that has already started ends,
  // because it holds the register port for several accesses
  task automatic stop_error_poller();
    err_poll_enable = 1'b0;
    while (err_poll_busy) @(posedge clk);
    apb_lock();
    apb_locked = 1'b0;
  endtask

  initial begin : error_poller
    int popped;
    forever begin
      @(posedge clk);
      if (err_poll_enable && rst_n && edges_since_release > 3 && cycle >= err_next_poll) begin
        err_poll_busy = 1'b1;
        drain_records(popped);
        err_poll_busy = 1'b0;
        err_next_poll = cycle + err_poll_gap;
      end
    end
  end

  // Reset
  task automatic apply_reset(int low_cycles);
    #2;
    rst_n = 1'b0;
    evb_model_reset();
    foreach (shadow_timeout[c]) shadow_timeout[c] = TimeoutReset;
    shadow_orphan_wait = OrphanWaitReset;
    watchdog_bound = TimeoutReset + OrphanWaitReset + 20_000;
    repeat (low_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    note("reset released");
    wait (edges_since_release >= 3);
    @(posedge clk);
  endtask

  // Traffic plan
  function automatic int add_accept(bit [31:0] event_id, int cls, int bcid, int hint = 0,
                                    bit hint_valid = 1'b0, longint not_before = 0);
    accept_t accept;
    accept.word = accept_word(event_id, bcid, cls, hint, hint_valid);
    accept.index = accept_next++;
    accept.not_before = not_before;
    accept_queue.push_back(accept);
    return accept.index;
  endfunction

  function automatic tb_frag plan_fragment(int port, bit [31:0] event_id, int cls, int bcid,
                                           int length, int accept_index = -1,
                                           fault_e fault = FaultNone);
    tb_frag frag;
    frag = make_frag(rng, port, event_id, cls, bcid, length, fault);
    frag.gap = rng.range(0, plan_gap_max);
    frag.bubble_percent = plan_bubble;
    frag.accept_index = accept_index;
    frag.accept_delay = rng.range(0, plan_accept_delay_max);
    links[port].frags.push_back(frag);
    return frag;
  endfunction

  function automatic void plan_event(bit [31:0] event_id, int cls, logic [NumPorts-1:0] ports,
                                     int min_length, int max_length, int bcid,
                                     int accept_index = -1);
    tb_frag frag;
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p]) begin
        frag =
            plan_fragment(p, event_id, cls, bcid, rng.range(min_length, max_length), accept_index);
      end
    end
  endfunction

  // Waiting
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Start a data-driven run with one event whose first port leads the others
  // by 200 cycles, so that its header waits for agreement. A test that times
  // its first events then finds the newest ID set.
  task automatic start_run_agreed(bit [31:0] event_id, int cls, logic [NumPorts-1:0] ports);
    localparam int unsigned Lag = 200;
    tb_frag frag;
    int lead;
    int bcid;
    longint start;
    longint agreed;
    lead  = -1;
    bcid  = rng.range(0, int'(BcidMaxReset));
    start = cycle + 10;
    note($sformatf(
         "run started by event %0d on ports %04h, the first %0d cycles ahead", event_id, ports, Lag
         ));
    for (int p = 0; p < NumPorts; p++) begin
      if (!ports[p]) continue;
      frag = plan_fragment(p, event_id, cls, bcid, rng.range(0, 4));
      frag.not_before = lead < 0 ? start : start + Lag;
      if (lead < 0) lead = p;
    end
    wait_drained();

    // Check that the first header was held until another port sent its word 2
    agreed = -1;
    for (int p = lead + 1; p < NumPorts; p++) begin
      if (ports[p] && (agreed < 0 || links[p].first_cycle + HeaderWord2 < agreed))
        agreed = links[p].first_cycle + HeaderWord2;
    end
    if (agreed >= 0 && links[lead].last_end <= agreed) begin
      tb_fail($sformatf(
              "port %0d took the trailer of run start event %0d at %0d, before word 2 of another port at %0d",
              lead,
              event_id,
              links[lead].last_end,
              agreed
              ));
    end
    expect_sent(event_id, 1'b0, 16'(ports));
  endtask

  task automatic set_id_window(logic [31:0] width);
    cfg_write(IdWindowRegister, width);
  endtask

  task automatic wait_links_idle();
    wait_active = 1'b1;
    while (!links_idle()) @(posedge clk);
    wait_active = 1'b0;
  endtask

  task automatic wait_events(longint count);
    wait_active = 1'b1;
    while (events_out < count) @(posedge clk);
    wait_active = 1'b0;
  endtask

  task automatic wait_drained();
    logic [31:0] status;
    wait_links_idle();
    wait_active = 1'b1;
    wait_cycles(64);
    forever begin
      reg_read(RegStatus, status);
      if (status[StatusDrained]) break;
      wait_cycles(16);
    end
    wait_active = 1'b0;
  endtask

  // End of test checks
  task automatic check_statistics();
    logic [ApbAddrW-1:0] addresses[$];
    logic [31:0] value;
    int expected;
    int exact;
    int known;
    int compared;
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < 4; k++)
      addresses.push_back(RegPortStatBase + ApbAddrW'(PortStatStride * p + 4 * k));
    end
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < 8; k++)
      addresses.push_back(RegClassStatBase + ApbAddrW'(ClassStatStride * c + 4 * k));
    end
    for (int k = 0; k < int'(stats_out_of_order ? NumGlobalStats : NumGlobalStats - 2); k++)
      addresses.push_back(RegGlobalStatBase + ApbAddrW'(4 * k));
    addresses.push_back(OutOfWindowStatistic);
    addresses.push_back(SpyMissesStatistic);
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < 3; k++)
      addresses.push_back(RegMonStatBase + ApbAddrW'(MonStatStride * c + 4 * k));
    end
    addresses.push_back(RegMonCharged);
    for (int k = 0; k < NumBusyCauses; k++) addresses.push_back(RegBusyTimeBase + ApbAddrW'(4 * k));
    compared = 0;
    foreach (addresses[i]) begin
      known = evb_model_stat_expect(int'(addresses[i]), expected, exact);
      reg_read(addresses[i], value);
      if (evb_model_check_read(int'(addresses[i]), value) != 0) begin
        tb_fail($sformatf(
                "statistic 0x%03h reads %0d, outside the model's range: %s",
                addresses[i],
                value,
                evb_model_message()
                ));
      end
      if (exact == 0) continue;
      compared++;
      if (value != expected) begin
        tb_fail($sformatf(
                "statistic 0x%03h reads %0d, model expects %0d", addresses[i], value, expected));
      end
    end
    note($sformatf("%0d statistics compared with the model", compared));
  endtask

  // Register port of the bound fault modules
  function automatic int ram_register(string name, int depth, int width);
    ram_name.push_back(name);
    ram_depth.push_back(depth);
    ram_width.push_back(width);
    return ram_name.size() - 1;
  endfunction

  function automatic void ram_hit(int slot, int row, int offset);
    ram_hit_t hit;
    hit.slot = slot;
    hit.row = row;
    hit.offset = offset;
    ram_hits.push_back(hit);
  endfunction

  // Search every macro for a stored 32-bit word, between two clock edges
  task automatic ram_search(logic [31:0] pattern);
    ram_hits.delete();
    ram_op = RamOpSearch;
    ram_pattern = pattern;
    ->ram_request;
    #1;
  endtask

  // Flip one stored bit of a macro row, between two clock edges
  task automatic ram_flip(int slot, int row, int bit_index);
    ram_op = RamOpFlip;
    ram_target = slot;
    ram_row = row;
    ram_bit = bit_index;
    ->ram_request;
    #1;
  endtask

  task automatic ram_read(int slot, int row, output logic [255:0] value);
    ram_op = RamOpRead;
    ram_target = slot;
    ram_row = row;
    ->ram_request;
    #1;
    value = ram_value;
  endtask

  // Report the tready-low runs still open
  function automatic void flush_stalls();
    foreach (stall_start[p]) begin
      if (stall_start[p] >= 0) begin
        evb_model_port_stall(p, stall_start[p], cycle);
        stall_start[p] = -1;
      end
    end
  endfunction

  task automatic finish_test();
    int popped;
    int mismatches;
    note("traffic planned, running until the block drains");
    wait_drained();
    err_poll_enable = 1'b0;
    apb_lock();
    apb_locked = 1'b0;
    do drain_records(popped); while (popped > 0);
    note("drained");
    flush_stalls();
    mismatches = evb_model_finish();
    if (mismatches != 0) begin
      tb_fail($sformatf("model finish: %0d mismatches, last: %s", mismatches, evb_model_message()));
    end
    reg_check(RegFreeCells, "FREE_CELLS");
    reg_check(RegFreeHandles, "FREE_HANDLES");
    reg_check(RegErrCount, "ERR_COUNT");
    if (check_irq_at_finish) reg_check(RegIrqStatus, "IRQ_STATUS");
    check_statistics();
    end_test("");
  endtask

  // Print a measured figure against its target, and fail on a miss
  function automatic void print_figure(string name, real value, string target, bit pass,
                                       bit whole = 1'b0);
    if (whole)
      $display("FIGURE %s %0d %s %s", name, longint'(value), target, pass ? "PASS" : "FAIL");
    else $display("FIGURE %s %0.4f %s %s", name, value, target, pass ? "PASS" : "FAIL");
    if (!pass) begin
      if (figure_misses > 0) figure_missed = {figure_missed, ","};
      figure_missed = {figure_missed, name};
      figure_misses++;
      tb_fail($sformatf("%s misses its target (%s)", name, target));
    end
  endfunction

  `include "tb_evb_tests.svh"
  `include "tb_evb_plan_tests.svh"
  `include "tb_evb_target_tests.svh"
  `include "tb_evb_wrap_tests.svh"
  `include "tb_evb_window_tests.svh"
  `include "tb_evb_monitor_tests.svh"
  `include "tb_evb_spy_tests.svh"
  `include "tb_evb_spy_release_tests.svh"
  `include "tb_evb_admission_tests.svh"

  // Reset and settings common to every test
  task automatic start_test();
    for (int p = 0; p < NumPorts; p++) links[p] = new();
    foreach (stall_start[p]) stall_start[p] = -1;
    foreach (ready_percent[d]) begin
      ready_percent[d] = 100;
      stall_from[d] = 0;
      stall_until[d] = 0;
      first_beat_dest[d] = -1;
    end
    // Start high so that the first reset has a falling edge
    rst_n = 1'b1;
    frag_tvalid = '0;
    frag_tlast = '0;
    frag_tdata = '0;
    trig_tvalid = 1'b0;
    trig_tdata = '0;
    evt_tready = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy_history = '0;
    trig_gap = 16;
    accept_latency = 0;
    last_accept_cycle = -1000;
    drained_seen = -1;
    input_last = -1;
    err_poll_gap = 256;
    timeout_late_min = 1 << 40;
    max_cycles = DefaultMaxCycles;
    foreach (shadow_timeout[c]) shadow_timeout[c] = TimeoutReset;
    shadow_orphan_wait = OrphanWaitReset;
    watchdog_bound = TimeoutReset + OrphanWaitReset + 20_000;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) begin
      tb_fail("seed 0 is not allowed");
      end_test("bad seed");
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose = $test$plusargs("verbose");
    rng = new(longint'(seed));
    note($sformatf(
         "seed %0d, %0d ports, %0d cells, %0d handles", seed, NumPorts, NumCells, NumHandles));

    evb_model_init(NumPorts, NumDests, NumCells, NumHandles);
    check_crc_helpers();
    apply_reset(5);
    err_poll_enable = 1'b1;
  endtask

  function automatic bit test_selected(string name);
    string selected;
    test_known[name] = 1'b1;
    if (!$value$plusargs("test=%s", selected)) selected = "smoke";
    return selected == name;
  endfunction

  // Test processes
  // Each test runs from reset to its end in an initial process of its own,
  // because the Verilator model inlines every task a process calls into that
  // process, and one process that held all the tests became a C++ function
  // too large to compile.
  `define TB_TEST(NAME, CALL) \
  initial begin : run_``NAME \
    if (test_selected(`"NAME`")) begin \
      start_test(); \
      CALL; \
      finish_test(); \
    end \
  end

  `TB_TEST(smoke, test_smoke())
  `TB_TEST(ports16, test_ports16())
  `TB_TEST(classes4, test_classes4())
  `TB_TEST(policies, test_policies())
  `TB_TEST(id_order, test_id_order())
  `TB_TEST(trigger_mode, test_trigger_mode())
  `TB_TEST(errors, test_errors())
  `TB_TEST(timeout_discard, test_timeout(1'b0))
  `TB_TEST(timeout_forward, test_timeout(1'b1))
  `TB_TEST(race, test_race())
  `TB_TEST(late_after_timeout, test_late_after_timeout())
  `TB_TEST(dup_same_port, test_dup_same_port())
  `TB_TEST(backpressure, test_backpressure())
  `TB_TEST(reset_mid_traffic, test_reset_mid_traffic())
  `TB_TEST(cfg_drained, test_cfg_drained())
  `TB_TEST(lossless_headroom, test_lossless_headroom())
  `TB_TEST(one_bank, test_one_bank())
  `TB_TEST(throughput, test_throughput())
  `TB_TEST(latency, test_latency())
  `TB_TEST(latency_cells, test_latency_cells())
  `TB_TEST(latency_follow, test_latency_follow())
  `TB_TEST(egress_rate, test_egress_rate())
  `TB_TEST(egress_rate_lockstep, test_egress_rate_lockstep())
  `TB_TEST(sweep, test_sweep())
  `TB_TEST(header_check, test_header_check())
  `TB_TEST(class_reserve, test_class_reserve())
  `TB_TEST(id_order_lost, test_id_order_lost())
  `TB_TEST(cfg_keeps_history, test_cfg_keeps_history())
  `TB_TEST(watermark_reset, test_watermark_reset())
  `TB_TEST(handle_reuse, test_handle_reuse())
  `TB_TEST(retry_wake, test_retry_wake())
  `TB_TEST(header_rate, test_header_rate())
  `TB_TEST(err_queue_full, test_err_queue_full())
  `TB_TEST(busy_causes, test_busy_causes())
  `TB_TEST(space_no_stall, test_space_no_stall())
  `TB_TEST(lossy_refuse, test_lossy_refuse())
  `TB_TEST(accept_meets_header, test_accept_meets_header())
  `TB_TEST(timeout_long, test_timeout_long())
  `TB_TEST(dest_edges, test_dest_edges())
  `TB_TEST(class_field, test_class_field())
  `TB_TEST(memory_errors, test_memory_errors())
  `TB_TEST(id_order_loss, test_id_order_loss())
  `TB_TEST(id_order_wrap_loss, test_id_order_wrap_loss())
  `TB_TEST(id_order_full_lossless, test_id_order_full_lossless())
  `TB_TEST(id_order_full_lossy, test_id_order_full_lossy())
  `TB_TEST(irq_clear_race, test_irq_clear_race())
  `TB_TEST(late_accept, test_late_accept())
  `TB_TEST(id_wrap_tombstone, test_id_wrap_tombstone(1'b0))
  `TB_TEST(id_wrap_tombstone_trigger, test_id_wrap_tombstone(1'b1))
  `TB_TEST(id_wrap_idle_class, test_id_wrap_idle_class())
  `TB_TEST(id_wrap_late_class, test_id_wrap_late_class())
  `TB_TEST(id_wrap_accept_meets, test_id_wrap_accept_meets())
  `TB_TEST(id_wrap_quarter, test_id_wrap_quarter())
  `TB_TEST(id_wrap_two_classes, test_id_wrap_two_classes())
  `include "tb_evb_window_runs.svh"
  `include "tb_evb_monitor_runs.svh"
  `include "tb_evb_spy_runs.svh"
  `include "tb_evb_spy_release_runs.svh"
  `include "tb_evb_admission_runs.svh"

  `undef TB_TEST

  // Fail a test name that no process runs, once every process has looked
  initial begin : unknown_test
    string selected;
    #1;
    if (!$value$plusargs("test=%s", selected)) selected = "smoke";
    if (!test_known.exists(selected)) begin
      test_name = selected;
      tb_fail($sformatf("unknown test %s", selected));
      end_test("unknown test");
    end
  end

  // Stream rules at every port
  for (genvar p = 0; p < NumPorts; p++) begin : g_frag_rules
    `EVB_ASSERT(frag_hold,
                frag_tvalid[p] && !frag_tready[p] |=> frag_tvalid[p] && $stable(
                    frag_tdata[p]
                ) && $stable(
                    frag_tlast[p]
                ),
                clk, rst_n)
  end

  for (genvar d = 0; d < NumDests; d++) begin : g_evt_rules
    `EVB_ASSERT(evt_hold,
                evt_tvalid[d] && !evt_tready[d] |=> evt_tvalid[d] && $stable(
                    evt_tdata[d]
                ) && $stable(
                    evt_tkeep[d]
                ) && $stable(
                    evt_tlast[d]
                ),
                clk, rst_n)
    `EVB_ASSERT_KNOWN(evt_valid_known, evt_tvalid[d], clk, rst_n)
    `EVB_ASSERT(evt_data_known,
                evt_tvalid[d] |-> !$isunknown({evt_tdata[d], evt_tkeep[d], evt_tlast[d]}), clk,
                rst_n)
  end

  `EVB_ASSERT(trig_hold, trig_tvalid && !trig_tready |=> trig_tvalid && $stable(trig_tdata), clk,
              rst_n)
  `EVB_ASSERT_KNOWN(outputs_known, {frag_tready, trig_tready, busy, busy_cause, pready, irq}, clk,
                    rst_n)
  `EVB_ASSERT(busy_has_causes, |busy_cause |-> busy, clk, rst_n)

  // Register port rules
  `EVB_ASSERT(apb_setup_then_access, psel && !penable |=> psel && penable, clk, rst_n)
  `EVB_ASSERT(apb_hold, psel && penable && !pready |=> psel && penable && $stable
                        ({paddr, pwrite, pwdata, pstrb}), clk, rst_n)
  `EVB_ASSERT(apb_no_wait,
              psel && penable && edges_since_release > 2 && (pwrite || !spy_wait_address(paddr
              )) |-> pready, clk, rst_n)
  `EVB_ASSERT(apb_wait_limit, psel && penable && !pready |-> apb_wait_count < SpyWaitLimit - 1,
              clk, rst_n)

  // Access cycles of the current access phase that ended without pready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_wait_count <= 0;
    else if (psel && penable && !pready) apb_wait_count <= apb_wait_count + 1;
    else apb_wait_count <= 0;
  end
  `EVB_ASSERT(apb_read_known, psel && penable && pready && !pwrite |-> !$isunknown
                              ({prdata, pslverr}), clk, rst_n)

endmodule
