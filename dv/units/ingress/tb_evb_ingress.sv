// Ingress port testbench

module tb_evb_ingress;

  import evb_pkg::*;
  import evb_ingress_pkg::*;

  localparam int unsigned PortUnderTest = (NumPorts > 3) ? 3 : NumPorts - 1;
  localparam int unsigned FragMaxCells = 256;
  localparam int unsigned OrphanWait = 100;
  localparam int unsigned OrphanSlack = 12;
  localparam int unsigned BcidMax = 3563;
  localparam int unsigned DrainLimit = 20_000;
  localparam int unsigned QuietCycles = 8;

  typedef enum int {
    OutAccepted,
    OutLaneDrop,
    OutDuplicate,
    OutDisabled,
    OutFraming
  } outcome_e;

  typedef enum int {
    PlanAccept,
    PlanDrop,
    PlanRetryRelease,
    PlanRetryAccept,
    PlanOrphan,
    PlanAgreement
  } plan_e;

  typedef struct packed {
    int accepted;
    int dropped;
    int flagged;
    int framing;
    int truncated;
    int duplicate;
  } counts_t;

  // One fragment on the wire, its lane plan and its predicted outcome
  class Fragment;
    int number;
    word_t words[$];
    plan_e plan;
    drop_reason_e reason;
    int grant;
    bit force_truncated;
    bit bcid_mismatch;
    int retries;
    int wake_delay;
    int space_retries;
    int space_delay;
    outcome_e outcome;
    event_id_t event_id;
    class_t cls;
    class_t event_cls;
    bcid_t bcid;
    int length;
    int grant_given;
    bit lane_truncated;
    int cells;
    int stored_words;
    int unused;
    frag_flags_t flags;
    handle_t handle;
    word_t payload[$];
    bit looked_up;
    longint decided_cycle;

    function new();
      plan = PlanAccept;
      decided_cycle = -1;
      reason = DropNone;
      grant = -1;
      force_truncated = 1'b0;
      bcid_mismatch = 1'b0;
      retries = 0;
      wake_delay = 20;
      space_retries = 0;
      space_delay = 0;
    endfunction
    // Reference CRC-32 (zlib), fed byte by byte with each word little-endian
    static function automatic logic [31:0] ref_crc32(word_t words[$], int count);
      logic [31:0] state;
      logic [ 7:0] data;
      state = 32'hFFFF_FFFF;
      for (int i = 0; i < count; i++) begin
        for (int b = 0; b < 4; b++) begin
          data  = words[i][8*b+:8];
          state = state ^ {24'h0, data};
          for (int k = 0; k < 8; k++) begin
            state = state[0] ? ((state >> 1) ^ 32'hEDB8_8320) : (state >> 1);
          end
        end
      end
      return ~state;
    endfunction

    // Reference header check: CRC-8 (0x07, init 0) over nine bytes, first byte first
    static function automatic logic [7:0] ref_crc8(word_t word1, word_t word2, logic [7:0] low);
      logic [7:0] bytes [9];
      logic [7:0] state;
      for (int b = 0; b < 4; b++) begin
        bytes[b]   = word1[31-8*b-:8];
        bytes[4+b] = word2[31-8*b-:8];
      end
      bytes[8] = low;
      state = 8'h00;
      for (int i = 0; i < 9; i++) begin
        state = state ^ bytes[i];
        for (int k = 0; k < 8; k++) begin
          state = state[7] ? ((state << 1) ^ 8'h07) : (state << 1);
        end
      end
      return state;
    endfunction

    // Build a well-formed fragment
    static function automatic Fragment build(event_id_t id, int payload_words, int declared = -1);
      Fragment f;
      class_t cls;
      bcid_t bcid;
      word_t word0;
      word_t word2;
      int length;
      f = new();
      length = (declared < 0) ? payload_words : declared;
      cls = class_t'($urandom_range(0, NumClasses - 1));
      bcid = bcid_t'($urandom_range(0, BcidMax));
      word2 = {3'b000, 13'(length), 4'b0000, bcid};
      word0 = {FragMarker, ref_crc8(id, word2, {6'b0, cls}), 6'b0, cls};
      f.words = '{word0, id, word2};
      for (int i = 0; i < payload_words; i++) begin
        f.words.push_back($urandom());
      end
      f.words.push_back(ref_crc32(f.words, f.words.size()));
      return f;
    endfunction

    // Recompute the header check and the trailer after editing a header
    static function automatic void reseal(Fragment f);
      int last;
      last = f.words.size() - 1;
      f.words[0][15:8] = ref_crc8(f.words[1], f.words[2], f.words[0][7:0]);
      f.words[last] = ref_crc32(f.words, last);
    endfunction
  endclass

  // Clock and reset
  logic clk;
  logic rst_ni;
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Port under test
  cfg_t cfg;
  logic run_start;
  word_t s_tdata;
  logic s_tvalid;
  logic s_tlast;
  logic s_tready;
  logic hdr_valid;
  hdr_req_t hdr;
  logic hdr_ready;
  logic rsp_valid;
  hdr_rsp_t rsp;
  wake_count_t release_count;
  wake_count_t accept_count;
  logic cell_valid;
  cell_data_t cell_data;
  logic cell_ready;
  logic cell_addr_valid;
  cell_addr_t cell_addr;
  logic link_valid;
  link_write_t link;
  logic link_ready;
  logic desc_valid;
  handle_t desc_handle;
  desc_t desc;
  logic desc_ready;
  logic close_valid;
  frag_close_t close;
  desc_pending_t desc_pending;
  frag_close_t close_queue[$];
  logic in_fragment;
  ingress_stat_t stat;

  evb_ingress #(
      .PortIndex(PortUnderTest)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .run_start_i      (run_start),
      .s_tdata_i        (s_tdata),
      .s_tvalid_i       (s_tvalid),
      .s_tlast_i        (s_tlast),
      .s_tready_o       (s_tready),
      .hdr_valid_o      (hdr_valid),
      .hdr_o            (hdr),
      .hdr_ready_i      (hdr_ready),
      .rsp_valid_i      (rsp_valid),
      .rsp_i            (rsp),
      .release_count_i  (release_count),
      .accept_count_i   (accept_count),
      .cell_valid_o     (cell_valid),
      .cell_data_o      (cell_data),
      .cell_ready_i     (cell_ready),
      .cell_addr_valid_i(cell_addr_valid),
      .cell_addr_i      (cell_addr),
      .link_valid_o     (link_valid),
      .link_o           (link),
      .link_ready_i     (link_ready),
      .desc_valid_o     (desc_valid),
      .desc_handle_o    (desc_handle),
      .desc_o           (desc),
      .desc_ready_i     (desc_ready),
      .desc_pending_o   (desc_pending),
      .close_valid_o    (close_valid),
      .close_o          (close),
      .in_fragment_o    (in_fragment),
      .stat_o           (stat)
  );

  // Environment settings, changed by the tests
  int valid_percent;
  int cell_ready_percent;
  int link_ready_percent;
  int desc_ready_percent;
  int hdr_ready_percent;
  int lane_latency_min;
  int lane_latency_max;
  int addr_delay_max;

  // Scoreboard state
  int errors;
  int checked_fragments;
  int fragment_count;
  counts_t expected;
  counts_t observed;
  Fragment outbox[$];
  Fragment lookup_queue[$];
  Fragment accept_queue[$];
  logic [WordW:0] stream_queue[$];
  Fragment stream_owner[$];
  int stream_position[$];
  Fragment answer_queue[$];
  bit model_prev_valid;
  event_id_t model_prev_id;
  handle_t next_handle;

  // Buffer and sink state
  cell_data_t cell_mem[cell_addr_t];
  cell_addr_t link_map[cell_addr_t];
  cell_addr_t free_pool[$];
  cell_addr_t addr_return_queue[$];
  int unsigned addr_return_time[$];

  // Stream measurement
  longint valid_cycles;
  longint taken_cycles;
  longint stall_cycles;
  int unsigned trailer_times[$];
  bit trailer_empty[$];
  bit empty_only;
  bit measure_latency;

  // Trailer in to close out with every sink ready and addresses back in 1 to 2 cycles. The
  // maximum covers a last cell that waits for the two-write window, and also holds for short
  // fragments because their trailers wait for the answer. The minimum is for fragments with cells.
  localparam int TrailerToCloseMin = 4;
  localparam int TrailerToCloseMax = 4;

  // Final answer to the trailer of an empty fragment offered back to back
  localparam int AnswerToTrailerMax = 1;
  int answer_trailer_max;
  int answer_trailer_count;
  int latency_min;
  int latency_max;

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  function automatic void check_reference_functions();
    word_t text[$];
    // "123456789" as words, with a one-byte tail handled by a separate byte loop
    logic [31:0] state;
    text  = '{32'h3433_3231, 32'h3837_3635};
    state = ~Fragment::ref_crc32(text, 2);
    for (int k = 0; k < 8; k++) begin
      if (k == 0) state = state ^ 32'h39;
      state = state[0] ? ((state >> 1) ^ 32'hEDB8_8320) : (state >> 1);
    end
    if (~state != 32'hCBF4_3926) begin
      $fatal(1, "reference CRC-32 self-check failed: %08h", ~state);
    end
    if (Fragment::ref_crc8(32'h3132_3334, 32'h3536_3738, 8'h39) != 8'hF4) begin
      $fatal(1, "reference CRC-8 self-check failed");
    end
  endfunction

  function automatic int ceil_cells(int words);
    return (words + CellWords - 1) / CellWords;
  endfunction

  // Predict the outcome from the words, the port state and the lane plan
  function automatic void predict(Fragment f);
    int n;
    int received;
    int body;
    int seen;
    int needed;
    bit header_bad;
    word_t word0;
    word_t word1;
    word_t word2;
    n = f.words.size();
    word0 = f.words[0];
    f.cls = word0[1:0];
    if (!cfg.port_enable[PortUnderTest]) begin
      f.outcome = OutDisabled;
      expected.dropped++;
      return;
    end
    if (n < 4) begin
      f.outcome = OutFraming;
      expected.framing++;
      return;
    end
    word1 = f.words[1];
    word2 = f.words[2];
    header_bad = (word0[31:16] != FragMarker) || (word0[7:2] != 0) || (word2[31:29] != 0) ||
        (word2[15:12] != 0) || (word2[28:16] > MaxPayloadWords) ||
        (Fragment::ref_crc8(word1, word2, word0[7:0]) != word0[15:8]);
    if (header_bad) begin
      f.outcome = OutFraming;
      expected.framing++;
      return;
    end
    f.event_id = word1;
    f.length = int'(word2[28:16]);
    f.bcid = word2[11:0];
    if (model_prev_valid && (model_prev_id == f.event_id)) begin
      f.outcome = OutDuplicate;
      expected.dropped++;
      expected.duplicate++;
      return;
    end
    lookup_queue.push_back(f);
    f.looked_up = 1'b1;
    if (f.plan == PlanDrop || f.plan == PlanOrphan) begin
      f.outcome = OutLaneDrop;
      expected.dropped++;
      if (f.plan == PlanDrop && f.reason == DropDuplicate) begin
        expected.duplicate++;
      end
      return;
    end

    // Accepted: apply the grant and the length limit
    f.outcome = OutAccepted;
    needed = ceil_cells(f.length);
    f.grant_given = (f.grant >= 0) ? f.grant : ((needed < FragMaxCells) ? needed : FragMaxCells);
    f.lane_truncated = f.force_truncated || (f.grant_given < needed);
    received = n - 4;
    body = (received < f.length) ? received : f.length;
    seen = ceil_cells(body);
    if (seen > f.grant_given) begin
      f.cells = f.grant_given;
      f.stored_words = f.grant_given * CellWords;
    end else begin
      f.cells = seen;
      f.stored_words = body;
    end
    f.unused = f.grant_given - f.cells;
    f.flags.crc_error = (f.words[n-1] != Fragment::ref_crc32(f.words, n - 1));
    f.flags.length_error = (received != f.length);
    f.flags.bcid_range = (f.bcid > BcidMax);
    f.flags.bcid_mismatch = f.bcid_mismatch;
    f.flags.truncated = f.lane_truncated || (seen > f.grant_given);
    for (int i = 0; i < f.stored_words; i++) begin
      f.payload.push_back(f.words[3+i]);
    end
    model_prev_valid = 1'b1;
    model_prev_id = f.event_id;
    accept_queue.push_back(f);
    expected.accepted++;
    if (f.flags.crc_error || f.flags.length_error || f.flags.bcid_range || f.flags.bcid_mismatch) begin
      expected.flagged++;
    end
    if (f.flags.truncated) begin
      expected.truncated++;
    end
  endfunction

  // Queue a fragment; its prediction is made in stream order below
  task automatic send(Fragment f);
    outbox.push_back(f);
  endtask

  always @(posedge clk) begin
    while (outbox.size() != 0) begin
      Fragment f;
      f = outbox.pop_front();
      f.number = fragment_count++;
      predict(f);
      for (int i = 0; i < f.words.size(); i++) begin
        stream_queue.push_back({(i == f.words.size() - 1), f.words[i]});
        stream_owner.push_back(f);
        stream_position.push_back(i);
      end
    end
  end

  // Drive the stream; the word is held until taken
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      // Offer the first queued word so it waits at the port when reset ends
      if (stream_queue.size() != 0) begin
        s_tvalid <= 1'b1;
        {s_tlast, s_tdata} <= stream_queue[0];
      end else begin
        s_tvalid <= 1'b0;
      end
    end else begin
      if (s_tvalid) begin
        valid_cycles++;
        if (s_tready) begin
          taken_cycles++;
        end else begin
          stall_cycles++;
        end
      end
      if (s_tvalid && s_tready) begin
        Fragment owner;
        owner = stream_owner.pop_front();
        check_trailer_hold(owner, stream_position.pop_front());
        void'(stream_queue.pop_front());
        if (s_tlast) begin
          trailer_times.push_back(cycle);
          trailer_empty.push_back(owner.words.size() == 4);
        end
      end
      if (stream_queue.size() != 0 && ((s_tvalid && !s_tready) || ($urandom_range(
              1, 100
          ) <= valid_percent))) begin
        s_tvalid <= 1'b1;
        {s_tlast, s_tdata} <= stream_queue[0];
      end else begin
        s_tvalid <= 1'b0;
      end
    end
  end

  // The word at position 3 + length waits for the final answer to the header
  task automatic check_trailer_hold(Fragment f, int position);
    int wait_cycles;
    if (!f.looked_up || position != 3 + f.length) begin
      return;
    end
    if (f.decided_cycle < 0 || f.decided_cycle >= cycle) begin
      fail($sformatf("fragment %0d: word %0d taken at %0d before its header was answered",
                     f.number, position, cycle));
      return;
    end
    wait_cycles = int'(cycle - f.decided_cycle);
    if (f.length == 0) begin
      answer_trailer_count++;
      if (wait_cycles > answer_trailer_max) begin
        answer_trailer_max = wait_cycles;
      end
    end
  endtask

  // ID lane model
  Fragment lane_fragment;
  int lane_attempt;
  bit lane_pending;
  bit lane_final;
  int unsigned lane_due;
  hdr_rsp_t lane_response;
  int unsigned lane_wake_time;
  int unsigned lane_first_retry;
  int unsigned lane_last_retry;
  bit lane_retried;
  bit lane_wake_on_accept;
  int unsigned bump_release_at;
  int unsigned bump_accept_at;
  int lookups_seen;
  int expired_resends;

  task automatic lane_request();
    hdr_rsp_t response;
    bit final_answer;
    int latency;
    if (lane_pending) begin
      fail("header request while one is outstanding");
    end
    if (lane_fragment == null) begin
      if (lookup_queue.size() == 0) begin
        fail($sformatf("unexpected lookup of event %08h", hdr.event_id));
        return;
      end
      lane_fragment = lookup_queue.pop_front();
      lane_attempt  = 0;
      lane_retried  = 1'b0;
      lookups_seen++;
      // A wake-up left over from the previous fragment would wake this one early
      bump_accept_at = 0;
      bump_release_at = 0;
    end else begin
      lane_attempt++;
    end

    // Compare the request with the fragment header
    if (hdr.port != port_t'(PortUnderTest) || hdr.event_id != lane_fragment.event_id ||
        hdr.cls != lane_fragment.cls || hdr.bcid != lane_fragment.bcid ||
        int'(hdr.length) != lane_fragment.length) begin
      fail($sformatf("request %p does not match fragment %0d", hdr, lane_fragment.number));
    end

    // Check the retry wake-up. After a retry that wakes on accepts the port also wakes once it
    // has held the header for the orphan wait, and then sends it with wait_expired.
    if (lane_attempt > 0) begin
      int unsigned expiry;
      expiry = lane_first_retry + OrphanWait;
      if (expiry < lane_last_retry) begin
        expiry = lane_last_retry;
      end
      if (hdr.wait_expired) begin
        if (!lane_wake_on_accept) begin
          fail($sformatf("fragment %0d sent with wait_expired after a retry that wakes on releases",
                         lane_fragment.number));
        end else if (cycle < lane_first_retry + OrphanWait) begin
          fail($sformatf("fragment %0d sent with wait_expired %0d cycles after its first retry",
                         lane_fragment.number, cycle - lane_first_retry));
        end
      end else if (cycle <= lane_wake_time) begin
        fail($sformatf(
             "fragment %0d re-sent at %0d before its wake-up at %0d",
             lane_fragment.number,
             cycle,
             lane_wake_time
             ));
      end
      if (lane_wake_on_accept && cycle > expiry + OrphanSlack) begin
        fail($sformatf(
             "fragment %0d re-sent %0d cycles after its first retry, wait is %0d",
             lane_fragment.number,
             cycle - lane_first_retry,
             OrphanWait
             ));
      end
    end else if (hdr.wait_expired) begin
      fail($sformatf("fragment %0d sent first with wait_expired", lane_fragment.number));
    end
    expired_resends += int'(hdr.wait_expired);
    if ((lane_fragment.plan == PlanOrphan || lane_fragment.plan == PlanAgreement) &&
        lane_attempt == ((lane_fragment.plan == PlanOrphan) ? 1 : lane_fragment.retries) &&
        !hdr.wait_expired) begin
      fail($sformatf("fragment %0d: wait ended without wait_expired", lane_fragment.number));
    end

    // Answer by plan
    latency = $urandom_range(lane_latency_min, lane_latency_max);
    response = '0;
    response.port = port_t'(PortUnderTest);
    final_answer = 1'b1;
    case (lane_fragment.plan)
      PlanAccept: begin
        response.disp = DispAccept;
      end
      PlanDrop: begin
        response.disp   = DispDrop;
        response.reason = lane_fragment.reason;
      end
      PlanRetryRelease, PlanRetryAccept: begin
        if (lane_attempt < lane_fragment.retries) begin
          response.disp = DispRetry;
          response.wake_on_accept = (lane_fragment.plan == PlanRetryAccept);
          response.wake_count = response.wake_on_accept ? accept_count : release_count;
          lane_wake_time = cycle + latency + lane_fragment.wake_delay;
          if (response.wake_on_accept) begin
            bump_accept_at  = lane_wake_time;
            bump_release_at = cycle + latency + lane_fragment.wake_delay / 2;
          end else begin
            bump_release_at = lane_wake_time;
            bump_accept_at  = cycle + latency + lane_fragment.wake_delay / 2;
          end
          final_answer = 1'b0;
        end else begin
          response.disp = DispAccept;
        end
      end
      PlanOrphan: begin
        if (lane_attempt == 0) begin
          response.disp = DispRetry;
          response.wake_on_accept = 1'b1;
          response.wake_count = accept_count;
          lane_wake_time = '1;
          final_answer = 1'b0;
        end else begin
          response.disp   = DispDrop;
          response.reason = DropOrphan;
        end
      end
      PlanAgreement: begin
        if (lane_attempt < lane_fragment.retries) begin
          // Another header takes over the wait before the last retry, and nothing wakes the last
          response.disp = DispRetry;
          response.wake_on_accept = 1'b1;
          response.wake_count = accept_count;
          if (lane_attempt + 1 < lane_fragment.retries) begin
            lane_wake_time = cycle + latency + lane_fragment.wake_delay;
            bump_accept_at = lane_wake_time;
          end else begin
            lane_wake_time = '1;
            bump_accept_at = 0;
          end
          bump_release_at = cycle + latency + 1 + $urandom_range(OrphanWait / 2);
          final_answer = 1'b0;
        end else if (lane_attempt < lane_fragment.retries + lane_fragment.space_retries) begin
          // Judged after the wait and refused for space
          response.disp = DispRetry;
          response.wake_count = release_count;
          lane_wake_time = cycle + latency + lane_fragment.space_delay;
          bump_release_at = lane_wake_time;
          bump_accept_at = cycle + latency + 2;
          final_answer = 1'b0;
        end else begin
          response.disp = DispAccept;
        end
      end
      default: ;
    endcase
    if (response.disp == DispRetry) begin
      if (!lane_retried) begin
        lane_first_retry = cycle + latency;
      end
      lane_retried = 1'b1;
      lane_last_retry = cycle + latency;
      lane_wake_on_accept = response.wake_on_accept;
    end
    if (response.disp == DispAccept) begin
      lane_fragment.handle = next_handle;
      next_handle++;
      response.handle = lane_fragment.handle;
      // Give every fourth event another class than the field, as an event
      // opened by another port's header would have
      lane_fragment.event_cls = (lane_fragment.event_id[3:2] == 2'd0) ?
          class_t'(lane_fragment.cls + 1'b1) : lane_fragment.cls;
      response.cls = lane_fragment.event_cls;
      response.grant = frag_cells_t'(lane_fragment.grant_given);
      response.truncated = lane_fragment.lane_truncated;
      response.bcid_mismatch = lane_fragment.bcid_mismatch;
    end
    lane_response = response;
    lane_due = cycle + latency;
    lane_pending = 1'b1;
    lane_final = final_answer;
  endtask

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid <= 1'b0;
      hdr_ready <= 1'b0;
      lane_pending = 1'b0;
      lane_fragment = null;
      bump_release_at = 0;
      bump_accept_at = 0;
    end else begin
      rsp_valid <= 1'b0;
      if (lane_pending && cycle >= lane_due) begin
        rsp_valid <= 1'b1;
        rsp <= lane_response;
        lane_pending = 1'b0;
        if (lane_final) begin
          answer_queue.push_back(lane_fragment);
          lane_fragment = null;
        end
      end
      if (hdr_valid && hdr_ready) begin
        lane_request();
      end
      if (cycle == bump_release_at) begin
        release_count <= release_count + 1'b1;
      end
      if (cycle == bump_accept_at) begin
        accept_count <= accept_count + 1'b1;
      end
      hdr_ready <= ($urandom_range(1, 100) <= hdr_ready_percent);
    end
  end

  // Buffer model: random ready, addresses back in order after a random delay
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_ready <= 1'b0;
      cell_addr_valid <= 1'b0;
      addr_return_queue.delete();
      addr_return_time.delete();
    end else begin
      if (cell_valid && cell_ready) begin
        cell_addr_t  addr;
        int unsigned due;
        if (free_pool.size() == 0) begin
          $fatal(1, "buffer model ran out of cells");
        end
        addr = free_pool.pop_front();
        cell_mem[addr] = cell_data;
        due = cycle + $urandom_range(1, addr_delay_max);
        if (addr_return_time.size() != 0 && due <= addr_return_time[$]) begin
          due = addr_return_time[$] + 1;
        end
        addr_return_queue.push_back(addr);
        addr_return_time.push_back(due);
      end
      cell_addr_valid <= 1'b0;
      if (addr_return_time.size() != 0 && cycle >= addr_return_time[0]) begin
        cell_addr_valid <= 1'b1;
        cell_addr <= addr_return_queue.pop_front();
        void'(addr_return_time.pop_front());
      end
      cell_ready <= ($urandom_range(1, 100) <= cell_ready_percent);
    end
  end

  // Link sink
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      link_ready <= 1'b0;
    end else begin
      if (link_valid && link_ready) begin
        if (link_map.exists(link.addr)) begin
          fail($sformatf("second link write for cell %0h", link.addr));
        end
        link_map[link.addr] = link.next;
      end
      link_ready <= ($urandom_range(1, 100) <= link_ready_percent);
    end
  end

  // Check a finished fragment against its prediction and free its cells
  task automatic check_fragment(handle_t handle, desc_t got, frag_close_t closed);
    Fragment f;
    cell_addr_t addr;
    cell_addr_t tails[NumChains];
    cell_addr_t cells[$];
    cell_data_t expected_data;
    int word;
    if (accept_queue.size() == 0) begin
      fail("descriptor written with no accepted fragment expected");
      return;
    end
    f = accept_queue.pop_front();

    // Descriptor and close
    if (handle != f.handle || int'(got.cells) != f.cells || int'(got.stored_words) != f.stored_words
        || int'(got.length) != f.length || got.bcid != f.bcid || got.flags != f.flags) begin
      fail($sformatf(
           "fragment %0d: descriptor h%0d cells %0d words %0d len %0d flags %b, expected h%0d cells %0d words %0d len %0d flags %b",
           f.number,
           handle,
           got.cells,
           got.stored_words,
           got.length,
           got.flags,
           f.handle,
           f.cells,
           f.stored_words,
           f.length,
           f.flags
           ));
    end
    if (closed.handle != f.handle || closed.cls != f.event_cls ||
        int'(closed.unused_grant) != f.unused)
        begin
      fail($sformatf("fragment %0d: close %p, expected unused %0d", f.number, closed, f.unused));
    end

    // Follow the four chains and compare every cell
    for (int k = 0; k < f.cells; k++) begin
      if (k < NumChains) begin
        addr = got.head[k];
      end else if (link_map.exists(tails[k%NumChains])) begin
        addr = link_map[tails[k%NumChains]];
      end else begin
        fail($sformatf("fragment %0d: no link to cell %0d", f.number, k));
        break;
      end
      tails[k%NumChains] = addr;
      cells.push_back(addr);
      if (!cell_mem.exists(addr)) begin
        fail($sformatf("fragment %0d: cell %0d at %0h was never written", f.number, k, addr));
        continue;
      end
      expected_data = '0;
      for (int i = 0; i < CellWords; i++) begin
        word = k * CellWords + i;
        if (word < f.stored_words) begin
          expected_data[i*WordW+:WordW] = f.payload[word];
        end
      end
      if (cell_mem[addr] != expected_data) begin
        fail($sformatf("fragment %0d: cell %0d data differs", f.number, k));
      end
    end

    // The last cell of each chain has no link
    foreach (cells[k]) begin
      if (k + NumChains >= f.cells && link_map.exists(cells[k])) begin
        fail($sformatf("fragment %0d: link written from last cell %0d", f.number, k));
      end
    end

    // Free the cells
    foreach (cells[k]) begin
      cell_mem.delete(cells[k]);
      link_map.delete(cells[k]);
      free_pool.push_back(cells[k]);
    end
    checked_fragments++;
  endtask

  // Descriptor sink, close and statistics monitor
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ready <= 1'b0;
    end else begin
      // Note the cycle of each final answer
      if (rsp_valid && rsp.disp != DispRetry) begin
        if (answer_queue.size() == 0) begin
          fail("final answer with no fragment in the lane");
        end else begin
          answer_queue.pop_front().decided_cycle = cycle;
        end
      end

      // Check that every closed descriptor not yet written is reported pending
      foreach (close_queue[i]) begin
        if (!((desc_pending.back_valid && desc_pending.back_handle == close_queue[i].handle) ||
              (desc_pending.front_valid && desc_pending.front_handle == close_queue[i].handle))) begin
          fail($sformatf("closed handle %0d not reported pending", close_queue[i].handle));
        end
      end

      // Queue each close, then match the descriptors to the closes in order
      if (close_valid) begin
        if (close_queue.size() >= 2) begin
          fail("third close before a descriptor");
        end
        close_queue.push_back(close);

        // Trailer to close, when every fragment in flight is accepted
        if (measure_latency && trailer_times.size() != 0) begin
          int latency;
          latency = int'(cycle - trailer_times.pop_front());
          if (trailer_empty.pop_front() || !empty_only) begin
            latency_min = (latency < latency_min) ? latency : latency_min;
            latency_max = (latency > latency_max) ? latency : latency_max;
          end
        end
      end
      if (desc_valid && desc_ready) begin
        if (close_queue.size() == 0) begin
          fail("descriptor before its close");
        end else if (close_queue[0].handle != desc_handle) begin
          fail($sformatf("descriptor of handle %0d, oldest close names %0d", desc_handle,
                         close_queue[0].handle));
          void'(close_queue.pop_front());
        end else begin
          check_fragment(desc_handle, desc, close_queue.pop_front());
        end
      end
      desc_ready <= ($urandom_range(1, 100) <= desc_ready_percent);

      // Count the statistics pulses
      if ((int'(stat.accepted) + int'(stat.dropped) + int'(stat.framing_error)) > 1) begin
        fail($sformatf("statistics pulse %p reports two ends", stat));
      end
      observed.accepted += int'(stat.accepted);
      observed.dropped += int'(stat.dropped);
      observed.flagged += int'(stat.flagged);
      observed.framing += int'(stat.framing_error);
      observed.truncated += int'(stat.truncated);
      observed.duplicate += int'(stat.duplicate);
    end
  end

  // Nothing moves while the port is in reset
  int reset_cycles = 0;
  always @(posedge clk) begin
    reset_cycles <= rst_ni ? 0 : reset_cycles + 1;
    if (reset_cycles != 0 && !rst_ni &&
        (s_tready || hdr_valid || cell_valid || link_valid || desc_valid || close_valid)) begin
      fail("port active in reset");
    end
  end

  // Wait until every queued fragment has been handled, failing after a long time without progress
  task automatic drain(string label);
    int quiet;
    int waited;
    longint progress;
    quiet = 0;
    waited = 0;
    progress = -1;
    while (quiet < QuietCycles) begin
      @(posedge clk);
      if (progress != taken_cycles + checked_fragments) begin
        progress = taken_cycles + checked_fragments;
        waited   = 0;
      end
      waited++;
      if (outbox.size() == 0 && stream_queue.size() == 0 && !s_tvalid && !in_fragment &&
          lookup_queue.size() == 0 && lane_fragment == null && accept_queue.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (waited > DrainLimit) begin
        fail($sformatf(
             "%s: no progress for %0d cycles (stream %0d, lookups %0d, accepts %0d)",
             label,
             DrainLimit,
             stream_queue.size(),
             lookup_queue.size(),
             accept_queue.size()
             ));
        break;
      end
    end
    $display("%0d: %s drained, %0d fragments checked, %0d errors", cycle, label, checked_fragments,
             errors);
  endtask

  function automatic string show_counts(counts_t counts);
    return $sformatf(
        "accepted %0d dropped %0d flagged %0d framing %0d truncated %0d duplicate %0d",
        counts.accepted,
        counts.dropped,
        counts.flagged,
        counts.framing,
        counts.truncated,
        counts.duplicate
    );
  endfunction

  task automatic compare_counts(string label);
    if (observed != expected) begin
      fail($sformatf(
           "%s: statistics %s, expected %s", label, show_counts(observed), show_counts(expected)));
    end
  endtask

  task automatic set_environment(int valid, int cell_rdy, int link_rdy, int desc_rdy, int hdr_rdy,
                                 int lat_min, int lat_max, int addr_max);
    valid_percent = valid;
    cell_ready_percent = cell_rdy;
    link_ready_percent = link_rdy;
    desc_ready_percent = desc_rdy;
    hdr_ready_percent = hdr_rdy;
    lane_latency_min = lat_min;
    lane_latency_max = lat_max;
    addr_delay_max = addr_max;
  endtask

  task automatic reset_port(int cycles);
    rst_ni <= 1'b0;
    @(posedge clk);
    outbox.delete();
    stream_queue.delete();
    stream_owner.delete();
    stream_position.delete();
    answer_queue.delete();
    close_queue.delete();
    lookup_queue.delete();
    accept_queue.delete();
    cell_mem.delete();
    link_map.delete();
    free_pool.delete();
    for (int i = 0; i < NumCells; i++) begin
      free_pool.push_back(cell_addr_t'((i * 7919) % NumCells));
    end
    model_prev_valid = 1'b0;
    expected = '{default: 0};
    observed = '{default: 0};
    repeat (cycles) @(posedge clk);
  endtask

  // Test: an empty fragment closes at its trailer while the cells of the fragment ahead of it
  // wait for the buffer. A fragment with payload can wait for a packer slot before its trailer
  // leaves the input queue, so only the empty ones are timed.
  task automatic test_close_backlog();
    int closed_behind;
    set_environment(100, 6, 100, 100, 100, 4, 4, 2);
    trailer_times.delete();
    trailer_empty.delete();
    empty_only = 1'b1;
    measure_latency = 1'b1;
    latency_min = 1 << 30;
    latency_max = 0;
    closed_behind = 0;
    fork
      begin
        for (int i = 0; i < 80; i++) begin
          send(Fragment::build(32'h4000 + i, $urandom_range(9, 70)));
          send(Fragment::build(32'h5000 + i, 0));
        end
      end
      begin
        forever begin
          @(posedge clk);
          if (desc_pending.back_valid && desc_pending.front_valid) closed_behind++;
        end
      end
    join_any
    drain("close backlog");
    disable fork;
    $display("%0d: empty fragments close %0d to %0d cycles after the trailer, cells 6%% ready",
             cycle, latency_min, latency_max);
    if (latency_max > TrailerToCloseMax) begin
      fail($sformatf("trailer to close up to %0d cycles while cells wait, limit %0d", latency_max,
                     TrailerToCloseMax));
    end
    empty_only = 1'b0;
    $display("%0d: %0d cycles with a second closed descriptor pending", cycle, closed_behind);
    if (closed_behind == 0) begin
      fail("no fragment closed behind a pending descriptor");
    end
    measure_latency = 1'b0;
  endtask

  // Test: payload lengths around the cell size and the maximum
  task automatic test_lengths();
    int lengths[8] = '{0, 1, 15, 16, 17, 64, 65, 4096};
    set_environment(80, 70, 70, 70, 80, 3, 15, 6);
    foreach (lengths[i]) begin
      $display("%0d: fragment of %0d payload words", cycle, lengths[i]);
      send(Fragment::build(32'h100 + i, lengths[i]));
    end
    drain("lengths");
  endtask

  // Run queued fragments with tvalid high and report the share of cycles with tready high
  task automatic measure_duty(string label, real target);
    longint valid_start;
    longint taken_start;
    real duty;
    valid_start = valid_cycles;
    taken_start = taken_cycles;
    drain(label);
    duty = real'(taken_cycles - taken_start) / real'(valid_cycles - valid_start);
    $display("%0d: tready duty with tvalid high, %s: %0.4f over %0d cycles", cycle, label, duty,
             valid_cycles - valid_start);
    if (duty < target) begin
      fail($sformatf("%s: tready duty %0.4f below %0.2f", label, duty, target));
    end
  endtask

  // Test: back-to-back fragments with tvalid always high and every sink ready
  task automatic test_back_to_back();
    int latency;
    if (!$value$plusargs("lane_latency=%d", latency)) begin
      latency = 10;
    end
    set_environment(100, 100, 100, 100, 100, latency, latency, 2);
    trailer_times.delete();
    trailer_empty.delete();
    measure_latency = 1'b1;
    latency_min = 1 << 30;
    latency_max = 0;
    answer_trailer_max = 0;
    answer_trailer_count = 0;
    for (int i = 0; i < 120; i++) begin
      send(Fragment::build(32'h1000 + i, $urandom_range(16, 600)));
    end
    send(Fragment::build(32'h2000, 4096));
    send(Fragment::build(32'h2001, 16));
    send(Fragment::build(32'h2002, 4096));
    measure_duty("16 to 600 and 4096 words", 0.98);

    for (int i = 0; i < 200; i++) begin
      send(Fragment::build(32'h2100 + i, 16));
    end
    $display("%0d: lookup answered %0d cycles after the request", cycle, latency);
    measure_duty("16 words", 0.98);

    // Short fragments wait for the answer at their trailer, so no duty target applies
    set_environment(100, 100, 100, 100, 100, 5, 5, 2);
    answer_trailer_max = 0;
    answer_trailer_count = 0;
    for (int i = 0; i < 60; i++) begin
      send(Fragment::build(32'h3000 + i, $urandom_range(0, 8)));
    end
    measure_duty("0 to 8 words, lookup in 5 cycles", 0.0);
    $display("%0d: answer to trailer of %0d empty fragments at most %0d cycles", cycle,
             answer_trailer_count, answer_trailer_max);
    if (answer_trailer_count == 0 || answer_trailer_max > AnswerToTrailerMax) begin
      fail($sformatf(
           "answer to trailer of an empty fragment %0d cycles over %0d fragments, limit %0d",
           answer_trailer_max,
           answer_trailer_count,
           AnswerToTrailerMax
           ));
    end

    // Check trailer to close over all three runs
    $display("%0d: trailer to close %0d to %0d cycles, address delay 1 to 2", cycle, latency_min,
             latency_max);
    if (latency_min > TrailerToCloseMin || latency_max > TrailerToCloseMax) begin
      fail($sformatf(
           "trailer to close %0d to %0d cycles, limit %0d to %0d",
           latency_min,
           latency_max,
           TrailerToCloseMin,
           TrailerToCloseMax
           ));
    end
    measure_latency = 1'b0;
  endtask

  // Test: checks at the header and the trailer, with resynchronization
  task automatic test_errors();
    Fragment f;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    send(Fragment::build(32'h10, 20));

    $display("%0d: CRC error", cycle);
    f = Fragment::build(32'h11, 33);
    f.words[f.words.size()-1] ^= 32'h0000_0100;
    send(f);

    $display("%0d: length errors, short and long", cycle);
    send(Fragment::build(32'h12, 10, 20));
    send(Fragment::build(32'h13, 30, 10));
    send(Fragment::build(32'h14, 0, 5));
    send(Fragment::build(32'h15, 5, 0));

    $display("%0d: BCID out of range", cycle);
    f = Fragment::build(32'h16, 8);
    f.words[2][11:0] = 12'd4000;
    Fragment::reseal(f);
    send(f);

    $display("%0d: marker error with a long body", cycle);
    f = Fragment::build(32'h17, 100);
    f.words[0][31:16] = 16'hEB1C;
    send(f);
    send(Fragment::build(32'h18, 17));

    $display("%0d: header check error", cycle);
    f = Fragment::build(32'h19, 40);
    f.words[0][15:8] ^= 8'h20;
    send(f);
    send(Fragment::build(32'h1A, 3));

    $display("%0d: reserved bits and length above the maximum", cycle);
    f = Fragment::build(32'h1B, 4);
    f.words[2][14] = 1'b1;
    Fragment::reseal(f);
    send(f);
    f = Fragment::build(32'h1C, 4);
    f.words[0][3] = 1'b1;
    Fragment::reseal(f);
    send(f);
    f = Fragment::build(32'h1D, 6, 4097);
    send(f);
    send(Fragment::build(32'h1E, 16));

    $display("%0d: fragments of one, two and three words", cycle);
    for (int words = 1; words <= 3; words++) begin
      f = Fragment::build(32'h20 + words, 0);
      while (f.words.size() > words) begin
        void'(f.words.pop_back());
      end
      send(f);
    end
    send(Fragment::build(32'h24, 1));
    drain("errors");
  endtask

  // Test: the port drops a repeat of its previous accepted event ID
  task automatic test_duplicate();
    Fragment f;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    $display("%0d: repeated ID, other ID, first ID again", cycle);
    send(Fragment::build(32'hA, 20));
    send(Fragment::build(32'hA, 40));
    send(Fragment::build(32'hB, 3));
    send(Fragment::build(32'hA, 3));
    $display("%0d: a dropped fragment does not arm the check", cycle);
    f = Fragment::build(32'hC, 5);
    f.plan = PlanDrop;
    f.reason = DropLate;
    send(f);
    send(Fragment::build(32'hC, 5));
    $display("%0d: duplicate reported by the ID lane", cycle);
    f = Fragment::build(32'hD, 50);
    f.plan = PlanDrop;
    f.reason = DropDuplicate;
    send(f);
    drain("duplicate");
    $display("%0d: run start clears the previous ID", cycle);
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
    model_prev_valid = 1'b0;
    send(Fragment::build(32'hC, 7));
    drain("duplicate after run start");
  endtask

  // Test: grants smaller than the fragment
  task automatic test_truncation();
    Fragment f;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    $display("%0d: 64 words with a grant of 2 cells", cycle);
    f = Fragment::build(32'h40, 64);
    f.grant = 2;
    send(f);
    $display("%0d: 65 words with a grant of 4 cells", cycle);
    f = Fragment::build(32'h41, 65);
    f.grant = 4;
    send(f);
    $display("%0d: 30 words with a grant of 0", cycle);
    f = Fragment::build(32'h42, 30);
    f.grant = 0;
    send(f);
    $display("%0d: 4096 words with a grant of 3", cycle);
    f = Fragment::build(32'h43, 4096);
    f.grant = 3;
    send(f);
    $display("%0d: a short fragment under a truncating grant", cycle);
    f = Fragment::build(32'h44, 10, 100);
    f.grant = 2;
    send(f);
    drain("truncation, quick lane");

    $display("%0d: grant of 1 decided after both cells filled", cycle);
    set_environment(100, 100, 100, 100, 100, 60, 60, 3);
    f = Fragment::build(32'h45, 200);
    f.grant = 1;
    send(f);
    f = Fragment::build(32'h46, 40);
    f.grant = 1;
    send(f);
    drain("truncation, slow lane");
  endtask

  // Test: drop, retry and orphan-wait dispositions
  task automatic test_dispositions();
    Fragment f;
    drop_reason_e reasons[6] = '{
        DropLate, DropOrphan, DropDuplicate, DropRefused, DropDisabled, DropOutOfWindow
    };
    longint stalls;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    foreach (reasons[i]) begin
      $display("%0d: drop %s with a long body", cycle, reasons[i].name());
      f = Fragment::build(32'h50 + i, 100 + 37 * i);
      f.plan = PlanDrop;
      f.reason = reasons[i];
      send(f);
      send(Fragment::build(32'h60 + i, 18));
    end
    drain("drops");

    // Retries in trigger-driven mode end well inside the orphan wait
    $display("%0d: retry woken by the accept count, long body", cycle);
    set_environment(100, 100, 100, 100, 100, 5, 5, 3);
    stalls = stall_cycles;
    f = Fragment::build(32'h70, 300);
    f.plan = PlanRetryAccept;
    f.retries = 1;
    f.wake_delay = 60;
    send(f);
    drain("trigger-driven retry");
    $display("%0d: %0d stalled cycles while the lookup was pending", cycle, stall_cycles - stalls);
    if (stall_cycles == stalls) begin
      fail("a pending lookup of a long fragment did not stall the stream");
    end

    $display("%0d: data-driven retries woken by the release count, outlasting the orphan wait",
             cycle);
    cfg.mode = ModeData;
    f = Fragment::build(32'h71, 200);
    f.plan = PlanRetryRelease;
    f.retries = 2;
    f.wake_delay = 2 * OrphanWait;
    send(f);
    f = Fragment::build(32'h72, 20);
    f.plan = PlanRetryAccept;
    f.retries = 1;
    f.wake_delay = 30;
    send(f);
    drain("data-driven retries");

    $display("%0d: orphan wait in trigger-driven mode", cycle);
    cfg.mode = ModeTrigger;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    f = Fragment::build(32'h73, 70);
    f.plan = PlanOrphan;
    send(f);
    send(Fragment::build(32'h74, 9));
    drain("orphan wait");
  endtask

  // Test: agreement waits in data-driven mode and out-of-window drops
  task automatic test_agreement();
    Fragment f;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    cfg.mode = ModeData;

    $display("%0d: agreement wait ended by the orphan wait, long body", cycle);
    f = Fragment::build(32'hA0, 150);
    f.plan = PlanAgreement;
    f.retries = 1;
    send(f);
    send(Fragment::build(32'hA1, 12));
    drain("agreement ended by the orphan wait");

    $display("%0d: woken twice by other waiting headers, then by the orphan wait", cycle);
    f = Fragment::build(32'hA2, 40);
    f.plan = PlanAgreement;
    f.retries = 3;
    f.wake_delay = OrphanWait / 3;
    send(f);
    drain("agreement woken by the count");

    $display("%0d: empty fragment held at its trailer through the wait", cycle);
    f = Fragment::build(32'hA3, 0);
    f.plan = PlanAgreement;
    f.retries = 1;
    send(f);
    drain("agreement of an empty fragment");

    $display("%0d: refused for space after the wait, which does not expire", cycle);
    f = Fragment::build(32'hA4, 90);
    f.plan = PlanAgreement;
    f.retries = 1;
    f.space_retries = 1;
    f.space_delay = 3 * OrphanWait;
    send(f);
    drain("space retry after the wait");

    $display("%0d: out of window with a long body, then the same ID again", cycle);
    f = Fragment::build(32'hA5, 300);
    f.plan = PlanDrop;
    f.reason = DropOutOfWindow;
    send(f);
    send(Fragment::build(32'hA5, 20));
    f = Fragment::build(32'hA6, 0);
    f.plan = PlanDrop;
    f.reason = DropOutOfWindow;
    send(f);
    send(Fragment::build(32'hA7, 5));
    drain("out of window");

    $display("%0d: out of window while the stream runs back to back", cycle);
    set_environment(100, 100, 100, 100, 100, 4, 4, 2);
    for (int i = 0; i < 20; i++) begin
      f = Fragment::build(32'hB00 + i, $urandom_range(0, 64));
      if (i % 3 == 1) begin
        f.plan = PlanDrop;
        f.reason = DropOutOfWindow;
      end
      send(f);
    end
    drain("out of window back to back");
    cfg.mode = ModeTrigger;
    $display("%0d: %0d headers sent again after the orphan wait", cycle, expired_resends);
    if (expired_resends != 4) begin
      fail($sformatf("%0d headers sent again after the orphan wait, expected 4", expired_resends));
    end
  endtask

  // Test: a disabled port consumes and counts without lookups
  task automatic test_disabled();
    Fragment f;
    set_environment(90, 80, 80, 80, 90, 3, 12, 5);
    cfg.port_enable[PortUnderTest] = 1'b0;
    for (int i = 0; i < 6; i++) begin
      send(Fragment::build(32'h80 + i, 20 * i));
    end
    f = Fragment::build(32'h90, 30);
    f.words[0][31:16] = 16'h0;
    send(f);
    f = Fragment::build(32'h91, 0);
    f.words = '{f.words[0]};
    send(f);
    drain("disabled port");
    if (lookups_seen != 0) begin
      fail("a disabled port looked a header up");
    end
    cfg.port_enable[PortUnderTest] = 1'b1;
    send(Fragment::build(32'h92, 33));
    drain("port enabled again");
  endtask

  // Test: reset in mid-fragment, then a fragment in the first cycle after it
  task automatic test_reset();
    Fragment f;
    set_environment(100, 90, 90, 90, 100, 3, 8, 4);
    send(Fragment::build(32'hC0, 40));
    send(Fragment::build(32'hC1, 300));
    repeat (2) @(posedge clk);
    while (stream_queue.size() >= 150) begin
      @(posedge clk);
    end
    $display("%0d: reset in mid-fragment", cycle);
    reset_port(5);

    // Reuse the last accepted ID, since reset clears the previous-ID register
    f = Fragment::build(32'hC1, 21);
    send(f);
    send(Fragment::build(32'hC2, 64));
    repeat (2) @(posedge clk);
    rst_ni <= 1'b1;
    $display("%0d: reset released with a fragment waiting", cycle);
    drain("after reset");
  endtask

  // Test: slow sinks, so finished fragments wait behind the one being closed
  task automatic test_backpressure(int count);
    Fragment f;
    set_environment(100, 40, 25, 8, 100, 2, 3, 8);
    for (int i = 0; i < count; i++) begin
      f = Fragment::build(32'h5000 + i, $urandom_range(0, 40));
      if ($urandom_range(0, 4) == 0) begin
        f.grant = $urandom_range(0, 2);
      end
      send(f);
    end
    drain("backpressure");
  endtask

  // Test: random mix of lengths, errors, dispositions and readiness
  task automatic test_random(int count);
    Fragment f;
    int choice;
    event_id_t id;
    set_environment(85, 75, 75, 75, 85, 2, 20, 6);
    if ($test$plusargs("data_driven")) begin
      cfg.mode = ModeData;
    end else if (!$test$plusargs("trigger_driven")) begin
      cfg.mode = build_mode_e'($urandom_range(0, 1));
    end
    $display("%0d: %s mode", cycle, cfg.mode.name());
    id = $urandom();
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(0, 9) != 0) begin
        id++;
      end
      choice = $urandom_range(0, 99);
      if (choice < 3) begin
        f = Fragment::build(id, 4096);
      end else if (choice < 40) begin
        f = Fragment::build(id, $urandom_range(0, 40));
      end else begin
        f = Fragment::build(id, $urandom_range(0, 300));
      end
      choice = $urandom_range(0, 99);
      if (choice < 5) begin
        f.words[f.words.size()-1] ^= 32'h8000_0000;
      end else if (choice < 10) begin
        f = Fragment::build(id, f.words.size() - 4, $urandom_range(0, 300));
      end else if (choice < 13) begin
        f.words[0][15:8] ^= 8'h01;
      end else if (choice < 15) begin
        while (f.words.size() > 2) begin
          void'(f.words.pop_back());
        end
      end
      choice = $urandom_range(0, 99);
      if (choice < 10) begin
        f.plan   = PlanDrop;
        f.reason = drop_reason_e'($urandom_range(1, 6));
      end else if (choice < 20) begin
        // Keep trigger-driven retries inside the orphan wait
        f.plan = (choice < 15) ? PlanRetryRelease : PlanRetryAccept;
        if (cfg.mode == ModeData) begin
          f.retries = $urandom_range(1, 2);
          f.wake_delay = $urandom_range(1, 2 * OrphanWait);
          if (choice >= 18) begin
            f.plan = PlanAgreement;
            f.wake_delay = $urandom_range(1, OrphanWait);
            f.space_retries = $urandom_range(0, 1);
            f.space_delay = $urandom_range(1, 2 * OrphanWait);
          end
        end else begin
          f.retries = 1;
          f.wake_delay = $urandom_range(1, OrphanWait / 2);
        end
      end else if (choice < 30) begin
        f.grant = $urandom_range(0, 4);
      end
      if ($urandom_range(0, 9) == 0) begin
        f.bcid_mismatch = 1'b1;
      end
      send(f);
      if (i % 50 == 49) begin
        $display("%0d: %0d random fragments queued", cycle, i + 1);
        while (stream_queue.size() >= 2000) begin
          @(posedge clk);
        end
      end
    end
    drain("random");
  endtask

  initial begin
    string test_name;
    int count;
    check_reference_functions();
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "lengths";
    end
    if (!$value$plusargs("count=%d", count)) begin
      count = 300;
    end
    $display("tb_evb_ingress: test %s, port %0d of %0d", test_name, PortUnderTest, NumPorts);

    // Configure the port
    cfg = '0;
    cfg.port_enable = '1;
    cfg.mode = ModeTrigger;
    cfg.bcid_max = bcid_t'(BcidMax);
    cfg.orphan_wait = 16'(OrphanWait);
    run_start = 1'b0;
    release_count = 16'h1234;
    accept_count = 16'h0042;
    s_tvalid = 1'b0;
    s_tlast = 1'b0;
    s_tdata = '0;
    errors = 0;
    set_environment(100, 100, 100, 100, 100, 4, 4, 3);

    // Start from reset
    reset_port(4);
    rst_ni <= 1'b1;
    @(posedge clk);

    case (test_name)
      "lengths": test_lengths();
      "back_to_back": test_back_to_back();
      "close_backlog": test_close_backlog();
      "errors": test_errors();
      "duplicate": test_duplicate();
      "truncation": test_truncation();
      "dispositions": test_dispositions();
      "agreement": test_agreement();
      "disabled": test_disabled();
      "reset": test_reset();
      "random": test_random(count);
      "backpressure": test_backpressure(count);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    compare_counts(test_name);

    // Every written cell belongs to a checked fragment
    if (cell_mem.size() != 0 || link_map.size() != 0) begin
      fail($sformatf("%0d cells and %0d links left over", cell_mem.size(), link_map.size()));
    end
    if (checked_fragments == 0 && test_name != "disabled") begin
      fail("no fragment was checked");
    end
    $display("tb_evb_ingress: %0d fragments checked, statistics %s", checked_fragments,
             show_counts(observed));
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
