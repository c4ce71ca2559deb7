// Spy reader testbench

`timescale 1ns / 1ps

module tb_evb_spy;
  import evb_pkg::*;

  localparam int unsigned GrantToLink = 5;
  localparam int unsigned GrantToData = 6;
  localparam int unsigned DescLatency = 3;
  localparam int unsigned GuardCycles = SpyGuardCycles;
  localparam int unsigned MaxFragWords = MaxPayloadWords;
  localparam int unsigned PortCells = NumCells / NumPorts;
  localparam int unsigned WordLimit = (PortCells * CellWords < MaxFragWords) ?
      PortCells * CellWords : MaxFragWords;
  localparam int unsigned StuckCycles = SpyWaitLimit + 64;

  typedef struct {
    cell_addr_t addr;
    logic       chain_end;
  } read_expect_t;

  typedef struct {
    longint unsigned link_cycle;
    cell_link_t      link;
    cell_return_t    ret;
  } return_item_t;

  typedef struct {
    longint unsigned due;
    desc_t           desc;
  } desc_item_t;

  logic            clk;
  logic            rst_n;

  // DUT ports
  logic            freeze_valid;
  event_rec_t      freeze;
  logic            frozen;
  logic            req_valid;
  spy_req_t        req;
  logic            rsp_valid;
  spy_rsp_t        rsp;
  event_rec_t      record;
  spy_flags_t      flags;
  logic            desc_rd_valid;
  port_t           desc_rd_port;
  handle_t         desc_rd_handle;
  logic            desc_rd_ready;
  logic            desc_return_valid;
  desc_t           desc_return;
  logic            rd_valid;
  cell_read_t      rd;
  logic            rd_ready;
  logic            rd_link_valid;
  cell_link_t      rd_link;
  logic            rd_return_valid;
  cell_return_t    rd_return;

  // Settings
  int              seed;
  int              num_freezes;
  int              num_requests;
  int              grant_pct;
  int              desc_grant_pct;
  int              link_error_pct;
  int              data_error_pct;
  bit              run_limit;
  bit              run_reset;
  bit              run_sweep;
  int              num_releases;

  // Cell memory and the frozen event
  cell_data_t      cell_mem            [int];
  cell_addr_t      link_mem            [int];
  bit              link_bad            [int];
  bit              data_bad            [int];
  int              cell_order          [        $];
  event_rec_t      event_rec;
  desc_t           frag_desc           [ NumPorts];
  int              frag_cells          [ NumPorts] [$];
  word_t           frag_words          [ NumPorts] [$];

  // Reference of the spy's places, last cell and flags
  int              model_port;
  int              model_place         [NumChains];
  int              model_last;
  spy_flags_t      model_flags;
  bit              model_frozen;

  // Expected and pending traffic
  read_expect_t    expected_reads      [        $];
  int              expected_desc_reads;
  bit              check_reads;
  int              stale_reads;
  int              stale_descs;
  return_item_t    pending_returns     [        $];
  desc_item_t      pending_descs       [        $];
  bit              block_cells;
  bit              block_descs;
  bit              held_at_release;
  int              cell_wait;
  int              desc_wait;

  // Progress
  longint unsigned cycle;
  int              errors;
  int              checks;
  int              requests_done;
  int              cell_reads;
  int              desc_reads;
  int              latency_max;
  int              data_answers;
  int              error_answers;
  int              cache_answers;
  int              walks_forward;
  int              walks_backward;
  int              link_errors_met;
  int              data_errors_met;
  int              timeouts;
  int              port_changes;
  int              release_steps       [string];

  tb_evb_clock_reset u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  evb_spy dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .freeze_valid_i     (freeze_valid),
      .freeze_i           (freeze),
      .frozen_i           (frozen),
      .req_valid_i        (req_valid),
      .req_i              (req),
      .rsp_valid_o        (rsp_valid),
      .rsp_o              (rsp),
      .record_o           (record),
      .flags_o            (flags),
      .desc_rd_valid_o    (desc_rd_valid),
      .desc_rd_port_o     (desc_rd_port),
      .desc_rd_handle_o   (desc_rd_handle),
      .desc_rd_ready_i    (desc_rd_ready),
      .desc_return_valid_i(desc_return_valid),
      .desc_return_i      (desc_return),
      .rd_valid_o         (rd_valid),
      .rd_o               (rd),
      .rd_ready_i         (rd_ready),
      .rd_link_valid_i    (rd_link_valid),
      .rd_link_i          (rd_link),
      .rd_return_valid_i  (rd_return_valid),
      .rd_return_i        (rd_return)
  );

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      finish_test();
    end
  endfunction

  function automatic int random_pct();
    return $urandom_range(0, 99);
  endfunction

  // Buffer and descriptor port models
  always @(posedge clk) begin : port_models
    bit ready_next;
    if (!rst_n) begin
      pending_returns.delete();
      pending_descs.delete();
      rd_ready          <= 1'b0;
      desc_rd_ready     <= 1'b0;
      rd_link_valid     <= 1'b0;
      rd_return_valid   <= 1'b0;
      desc_return_valid <= 1'b0;
      cell_wait = 0;
      desc_wait = 0;
    end else begin
      // Cell reads granted in the ending cycle
      if (rd_valid && rd_ready) begin : cell_grant
        return_item_t item;
        int cell_id;
        cell_id = int'(rd.addr);
        cell_reads++;
        checks++;
        if (rd.keep !== 1'b1 || rd.cls !== event_rec.cls) begin
          fail($sformatf("cell read %h with keep %b class %0d", rd.addr, rd.keep, rd.cls));
        end
        if (!frozen && held_at_release) begin
          held_at_release = 1'b0;
        end else if (!frozen) begin
          fail($sformatf("cell read %h while no event is frozen", rd.addr));
        end
        if (stale_reads > 0) begin
          stale_reads--;
        end else if (check_reads) begin
          if (expected_reads.size() == 0) begin
            fail($sformatf("unexpected cell read %h", rd.addr));
          end else begin
            read_expect_t expected;
            expected = expected_reads.pop_front();
            if (rd.addr !== expected.addr || rd.chain_end !== expected.chain_end) begin
              fail($sformatf(
                   "cell read %h chain end %b, expected %h chain end %b",
                   rd.addr,
                   rd.chain_end,
                   expected.addr,
                   expected.chain_end
                   ));
            end
          end
        end
        item.link_cycle = cycle + GrantToLink;
        item.link.next = link_mem.exists(cell_id) ? link_mem[cell_id] : cell_addr_t'($urandom);
        item.link.link_error = link_bad.exists(cell_id) && !rd.chain_end;
        item.ret.data = cell_mem.exists(cell_id) ? cell_mem[cell_id] : '0;
        item.ret.data_error = data_bad.exists(cell_id);
        item.ret.link_error = item.link.link_error;
        if (item.link.link_error) begin
          item.link.next = cell_addr_t'($urandom);
        end
        pending_returns.push_back(item);
      end

      // Descriptor reads granted in the ending cycle
      if (desc_rd_valid && desc_rd_ready) begin : desc_grant
        desc_item_t item;
        desc_reads++;
        checks++;
        if (desc_rd_handle !== event_rec.handle) begin
          fail($sformatf(
               "descriptor read of handle %0d, frozen %0d", desc_rd_handle, event_rec.handle));
        end
        if (stale_descs > 0) begin
          stale_descs--;
        end else if (check_reads && expected_desc_reads == 0) begin
          fail($sformatf("unexpected descriptor read of port %0d", desc_rd_port));
        end else if (check_reads) begin
          expected_desc_reads--;
        end
        item.due  = cycle + DescLatency;
        item.desc = frag_desc[desc_rd_port];
        pending_descs.push_back(item);
      end

      // Links and data of granted reads, in order
      rd_link_valid   <= 1'b0;
      rd_return_valid <= 1'b0;
      rd_link         <= cell_link_t'($urandom);
      rd_return.data  <= {16{$urandom}};
      foreach (pending_returns[k]) begin
        if (pending_returns[k].link_cycle == cycle + 1) begin
          rd_link_valid <= 1'b1;
          rd_link       <= pending_returns[k].link;
        end
        if (pending_returns[k].link_cycle + 1 == cycle + 1) begin
          rd_return_valid <= 1'b1;
          rd_return       <= pending_returns[k].ret;
        end
      end
      while (pending_returns.size() > 0 && pending_returns[0].link_cycle + 1 <= cycle + 1) begin
        void'(pending_returns.pop_front());
      end

      desc_return_valid <= 1'b0;
      desc_return       <= desc_t'({8{$urandom}});
      if (pending_descs.size() > 0 && pending_descs[0].due == cycle + 1) begin
        desc_return_valid <= 1'b1;
        desc_return       <= pending_descs[0].desc;
        void'(pending_descs.pop_front());
      end

      // Grant after a random delay, but never later than the guard allows
      cell_wait  = (rd_valid && !rd_ready) ? cell_wait + 1 : 0;
      ready_next = random_pct() < grant_pct || cell_wait >= int'(GuardCycles);
      rd_ready <= ready_next && !block_cells;
      desc_wait  = (desc_rd_valid && !desc_rd_ready) ? desc_wait + 1 : 0;
      ready_next = random_pct() < desc_grant_pct || desc_wait >= int'(GuardCycles);
      desc_rd_ready <= ready_next && !block_descs;
    end
    cycle <= cycle + 1;
  end

  // Build a frozen event with its fragments in the cell memory
  function automatic void make_event();
    int next_free;
    cell_mem.delete();
    link_mem.delete();
    link_bad.delete();
    data_bad.delete();
    cell_order.shuffle();
    next_free = 0;

    event_rec = event_rec_t'({8{$urandom}});
    event_rec.received = port_mask_t'($urandom);
    if (random_pct() < 20) begin
      event_rec.received = '1;
    end else if (event_rec.received == '0 && random_pct() < 80) begin
      event_rec.received[$urandom_range(0, NumPorts-1)] = 1'b1;
    end

    for (int p = 0; p < NumPorts; p++) begin
      int words;
      int cells;
      int pick;
      frag_cells[p].delete();
      frag_words[p].delete();
      frag_desc[p] = desc_t'({8{$urandom}});
      if (!event_rec.received[p]) begin
        continue;
      end

      // Size the fragment, from empty to the longest
      pick = random_pct();
      if (pick < 5) begin
        words = 0;
      end else if (pick < 20) begin
        words = $urandom_range(1, CellWords);
      end else if (pick < 55) begin
        words = $urandom_range(CellWords + 1, 16 * CellWords);
      end else if (pick < 80) begin
        words = $urandom_range(16 * CellWords + 1, WordLimit);
      end else begin
        words = WordLimit;
      end
      cells = (words + CellWords - 1) / CellWords;

      for (int w = 0; w < words; w++) begin
        frag_words[p].push_back($urandom);
      end
      for (int k = 0; k < cells; k++) begin
        int cell_id;
        cell_data_t data;
        cell_id = cell_order[next_free++];
        frag_cells[p].push_back(cell_id);
        data = '0;
        for (int i = 0; i < int'(CellWords); i++) begin
          if (k * CellWords + i < words) begin
            data[i*WordW+:WordW] = frag_words[p][k*CellWords+i];
          end
        end
        cell_mem[cell_id] = data;
      end

      // Link each cell to the next cell of its chain
      for (int k = 0; k < cells; k++) begin
        if (k + NumChains < cells) begin
          link_mem[frag_cells[p][k]] = cell_addr_t'(frag_cells[p][k+NumChains]);
        end else begin
          link_mem[frag_cells[p][k]] = cell_addr_t'($urandom);
        end
      end
      for (int c = 0; c < int'(NumChains) && c < cells; c++) begin
        frag_desc[p].head[c] = cell_addr_t'(frag_cells[p][c]);
      end
      frag_desc[p].cells = frag_cells_t'(cells);
      frag_desc[p].stored_words = length_t'(words);
      frag_desc[p].length = length_t'(words + ((random_pct() < 20) ? $urandom_range(1, 64) : 0));

      // Break links and data words
      if (cells > NumChains && random_pct() < link_error_pct) begin
        int k;
        k = $urandom_range(0, cells - NumChains - 1);
        link_bad[frag_cells[p][k]] = 1'b1;
      end
      for (int k = 0; k < cells; k++) begin
        if ($urandom_range(0, 999) < data_error_pct) begin
          data_bad[frag_cells[p][k]] = 1'b1;
        end
      end
    end
  endfunction

  // Forget the places, the descriptor and the last cell
  function automatic void model_clear();
    model_port = -1;
    model_last = -1;
    for (int c = 0; c < NumChains; c++) begin
      model_place[c] = 0;
    end
  endfunction

  // Predict the answer and the reads of one request
  function automatic void predict(spy_op_e op, int port, int word, output bit error,
                                  output word_t data);
    error = 1'b0;
    data  = '0;
    expected_reads.delete();
    expected_desc_reads = 0;

    if (!model_frozen) begin
      error = 1'b1;
      return;
    end
    if (port >= NumPorts || !event_rec.received[port]) begin
      error = op == SpyOpData;
      return;
    end

    // Fetch the descriptor of a new port
    if (model_port != port) begin
      model_clear();
      model_port = port;
      expected_desc_reads = 1;
    end

    case (op)
      SpyOpLength: begin
        data[12:0]  = 13'(frag_desc[port].length);
        data[28:16] = 13'(frag_desc[port].stored_words);
      end
      SpyOpInfo: begin
        data[11:0]  = frag_desc[port].bcid;
        data[20:16] = frag_desc[port].flags;
        data[31:23] = 9'(frag_desc[port].cells);
      end
      default: begin
        int k;
        int c;
        int depth;
        int start;
        int cells;
        cells = frag_cells[port].size();
        if (word >= frag_words[port].size()) begin
          error = 1'b1;
          return;
        end
        k = word / CellWords;
        c = k % NumChains;
        depth = k / NumChains;
        if (model_last == k) begin
          data = frag_words[port][word];
          return;
        end
        start = (depth >= model_place[c]) ? model_place[c] : 0;
        if (start > 0) begin
          walks_forward++;
        end
        if (depth < model_place[c]) begin
          walks_backward++;
        end
        for (int d = start; d <= depth; d++) begin
          read_expect_t item;
          int index;
          int cell_id;
          index = d * NumChains + c;
          cell_id = frag_cells[port][index];
          item.addr = cell_addr_t'(cell_id);
          item.chain_end = index + NumChains >= cells;
          expected_reads.push_back(item);
          model_last = index;
          if (data_bad.exists(cell_id)) begin
            model_flags.data_error = 1'b1;
          end
          if (d < depth && link_bad.exists(cell_id)) begin
            error = 1'b1;
            model_flags.link_error = 1'b1;
            model_place[c] = 0;
            link_errors_met++;
            return;
          end
          if (d == depth) begin
            model_place[c] = (link_bad.exists(cell_id) && !item.chain_end) ? depth : depth + 1;
          end
        end
        data = frag_words[port][word];
      end
    endcase
  endfunction

  // Wait for the answer of the request driven in this cycle
  task automatic await_answer(output int latency, output spy_rsp_t answer);
    @(negedge clk);
    req_valid = 1'b0;
    if (freeze_valid) begin
      freeze_valid = 1'b0;
      frozen = 1'b1;
      model_frozen = 1'b1;
    end
    latency = 1;
    while (!rsp_valid) begin
      @(negedge clk);
      latency++;
      if (latency > int'(StuckCycles)) begin
        fail("request never answered");
        finish_test();
      end
    end
    answer = rsp;
  endtask

  // Send one register read and check its answer, its reads and the flags
  task automatic spy_request(spy_op_e op, int port, int word, bit now = 1'b0,
                             bit with_freeze = 1'b0);
    bit error;
    word_t data;
    int latency;
    spy_rsp_t answer;
    if (!now) begin
      @(negedge clk);
    end
    if (with_freeze) begin
      model_frozen = 1'b0;
    end
    predict(op, port, word, error, data);
    if (with_freeze) begin
      start_freeze();
    end
    req_valid = 1'b1;
    req.op = op;
    req.port = SpySelectW'(port);
    req.word = SpyWordW'(word);
    await_answer(latency, answer);
    checks++;
    requests_done++;
    if (latency > latency_max) begin
      latency_max = latency;
    end
    if (latency > int'(SpyWaitLimit) - 1) begin
      fail($sformatf("answer after %0d cycles", latency));
    end
    if (answer.error !== error || answer.data !== data) begin
      fail($sformatf(
           "op %0d port %0d word %0d answered %h error %b, expected %h error %b",
           op,
           port,
           word,
           answer.data,
           answer.error,
           data,
           error
           ));
    end
    if (expected_reads.size() != 0 || expected_desc_reads != 0) begin
      fail($sformatf(
           "op %0d port %0d word %0d left %0d cell reads and %0d descriptor reads",
           op,
           port,
           word,
           expected_reads.size(),
           expected_desc_reads
           ));
    end
    error_answers += int'(answer.error);
    data_answers += int'(op == SpyOpData && !answer.error);

    // Flags settle with the last return of the request
    @(negedge clk);
    if (flags !== model_flags) begin
      fail($sformatf("flags %b, expected %b", flags, model_flags));
    end
    if (frozen && record !== event_rec) begin
      fail("record differs from the frozen event");
    end
  endtask

  // Raise the freeze in this cycle
  function automatic void start_freeze();
    make_event();
    freeze_valid = 1'b1;
    freeze = event_rec;
    model_clear();
    model_flags = '0;
  endfunction

  task automatic freeze_event();
    @(negedge clk);
    start_freeze();
    @(negedge clk);
    freeze_valid = 1'b0;
    frozen = 1'b1;
    model_frozen = 1'b1;
  endtask

  task automatic release_event();
    @(negedge clk);
    frozen = 1'b0;
    model_frozen = 1'b0;
  endtask

  // Freeze events until one has a fragment longer than one cell round
  task automatic freeze_long_event();
    for (int n = 0; n < 50; n++) begin
      release_event();
      freeze_event();
      if (frag_words[long_port()].size() > int'(CellWords * NumChains)) begin
        return;
      end
    end
    fail("no event with a long fragment");
  endtask

  function automatic int received_port();
    int p;
    p = $urandom_range(0, NumPorts - 1);
    for (int k = 0; k < NumPorts && !event_rec.received[p]; k++) begin
      p = (p + 1) % NumPorts;
    end
    return p;
  endfunction

  function automatic int long_port();
    int best;
    best = received_port();
    for (int p = 0; p < NumPorts; p++) begin
      if (event_rec.received[p] && frag_words[p].size() > frag_words[best].size()) begin
        best = p;
      end
    end
    return best;
  endfunction

  // Random reads of one frozen event
  task automatic random_requests(int count);
    int port;
    int word;
    port = received_port();
    word = 0;
    for (int n = 0; n < count; n++) begin
      int pick;
      int words;
      spy_op_e op;
      op = SpyOpData;
      pick = random_pct();
      words = (port < NumPorts) ? frag_words[port].size() : 0;
      if (pick < 40) begin
        word = word + 1;
      end else if (pick < 55) begin
        word = (word > 0) ? $urandom_range(0, word - 1) : 0;
      end else if (pick < 65) begin
        word = (words > 0) ? $urandom_range(0, words - 1) : 0;
      end else if (pick < 72) begin
        word = (word & ~(CellWords - 1)) | $urandom_range(0, CellWords - 1);
      end else if (pick < 76) begin
        word = $urandom_range(words, (1 << SpyWordW) - 1);
      end else if (pick < 80) begin
        word = words + $urandom_range(0, CellWords * NumChains);
      end else if (pick < 85) begin
        op = SpyOpLength;
      end else if (pick < 90) begin
        op = SpyOpInfo;
      end else if (pick < 97) begin
        port = received_port();
        word = (frag_words[port].size() > 0) ? $urandom_range(0, frag_words[port].size() - 1) : 0;
        port_changes++;
      end else begin
        port = $urandom_range(0, (1 << SpySelectW) - 1);
      end
      word = word % (1 << SpyWordW);
      spy_request(op, port, word);
      if (n % 500 == 499) begin
        $display("  %0d requests, %0d cell reads, longest answer %0d cycles", requests_done,
                 cell_reads, latency_max);
      end
    end
  endtask

  // Read every word of every fragment in order
  task automatic sweep_event();
    int reads_before;
    int cells;
    bit broken;
    for (int p = 0; p < NumPorts; p++) begin
      if (!event_rec.received[p]) begin
        continue;
      end
      spy_request(SpyOpLength, p, 0);
      spy_request(SpyOpInfo, p, 0);
      reads_before = cell_reads;
      for (int w = 0; w < frag_words[p].size(); w++) begin
        spy_request(SpyOpData, p, w);
      end
      cells  = frag_cells[p].size();
      broken = 1'b0;
      for (int k = 0; k < cells; k++) begin
        broken |= link_bad.exists(frag_cells[p][k]);
      end
      if (cell_reads - reads_before != cells && !broken) begin
        fail($sformatf("port %0d: %0d cell reads for %0d cells", p, cell_reads - reads_before, cells
             ));
      end
      if (frag_words[p].size() < (1 << SpyWordW)) begin
        spy_request(SpyOpData, p, frag_words[p].size());
      end
    end
  endtask

  // Jump back from the end of the longest fragment to its last cells
  task automatic backward_jumps();
    int port;
    int words;
    port  = long_port();
    words = frag_words[port].size();
    if (words == 0) begin
      return;
    end
    for (int n = 0; n < 8; n++) begin
      spy_request(SpyOpData, port, words - 1 - $urandom_range(0, CellWords * NumChains - 1
                  ) % words);
      spy_request(SpyOpData, port, $urandom_range(0, words - 1) / 2);
    end
  endtask

  // Requests with no event frozen, and one that meets the next freeze
  task automatic unfrozen_requests();
    release_event();
    for (int n = 0; n < 4; n++) begin
      spy_request(spy_op_e'($urandom_range(0, 2)), received_port(), 0);
    end
    spy_request(SpyOpData, received_port(), 0, 1'b0, 1'b1);
  endtask

  // Reads that are never granted reach the wait limit
  task automatic limit_requests();
    int port;
    int other;
    int other_chain;
    $display("phase: wait limit with reads that are never granted");
    freeze_long_event();
    port = long_port();
    spy_request(SpyOpLength, port, 0);

    // A cell read held at the buffer
    block_cells = 1'b1;
    check_reads = 1'b0;
    spy_request_limit(port, frag_words[port].size() - 1, 1'b0);

    // A second request waits for the held read and reaches the limit too
    spy_request_limit(port, 0, 1'b0);
    check_reads = 1'b1;

    // Let the held read go. Its return is dropped, so its data error sets no flag, and the next
    // request starts from the heads.
    data_bad[int'(rd.addr)] = 1'b1;
    block_cells = 1'b0;
    stale_reads = 1;
    for (int c = 0; c < NumChains; c++) begin
      model_place[c] = 0;
    end
    other_chain = ((frag_words[port].size() - 1) / CellWords + 1) % NumChains;
    spy_request(SpyOpData, port, other_chain * CellWords);
    spy_request(SpyOpData, port, frag_words[port].size() - 1);
    spy_request(SpyOpData, port, 0);

    // A descriptor read held at the store
    other = received_port();
    if (other == port) begin
      return;
    end
    block_descs = 1'b1;
    spy_request_limit(other, 0, 1'b1);
    block_descs = 1'b0;
    stale_descs = 1;
    model_clear();
    spy_request(SpyOpLength, other, 0);
    spy_request(SpyOpData, other, 0);
  endtask

  task automatic spy_request_limit(int port, int word, bit descriptor);
    int latency;
    spy_rsp_t answer;
    string what;
    @(negedge clk);
    req_valid = 1'b1;
    req.op = SpyOpData;
    req.port = SpySelectW'(port);
    req.word = SpyWordW'(word);
    if (descriptor) begin
      model_port = -1;
      model_last = -1;
    end
    await_answer(latency, answer);
    checks++;
    requests_done++;
    timeouts++;
    model_flags.timeout = 1'b1;
    what = descriptor ? "descriptor" : "cell";
    $display("  %s held: answered after %0d cycles with error %b", what, latency, answer.error);
    if (latency > int'(SpyWaitLimit) - 1 || answer.error !== 1'b1 || answer.data !== '0) begin
      fail($sformatf(
           "limit request answered %h error %b after %0d cycles", answer.data, answer.error, latency
           ));
    end
    @(negedge clk);
    if (flags !== model_flags) begin
      fail($sformatf("flags %b after the limit, expected %b", flags, model_flags));
    end
  endtask

  // Reset in the middle of a walk, then a read in the first cycle after it
  task automatic reset_in_walk();
    int port;
    $display("phase: reset during a walk");
    freeze_long_event();
    port = long_port();
    check_reads = 1'b0;
    @(negedge clk);
    req_valid = 1'b1;
    req.op = SpyOpData;
    req.port = SpySelectW'(port);
    req.word = SpyWordW'(frag_words[port].size() > 0 ? frag_words[port].size() - 1 : 0);
    @(negedge clk);
    req_valid = 1'b0;
    repeat ($urandom_range(4, 60)) @(negedge clk);
    frozen = 1'b0;
    model_frozen = 1'b0;
    u_clock.pulse($urandom_range(1, 4));
    check_reads = 1'b1;
    model_clear();
    model_flags = '0;
    if (record !== '0 || flags !== '0 || rsp_valid || rd_valid || desc_rd_valid) begin
      fail("spy state not cleared by reset");
    end
    spy_request(SpyOpData, port, 0, 1'b1);
    freeze_long_event();
    spy_request(SpyOpData, long_port(), 0);
  endtask

  // Release the freeze while a request is under way, in each step of it in turn or after a
  // random delay
  task automatic release_requests(int count);
    string steps[5] = '{"StateCheck", "StateFetch", "StateWalk", "StateData", "StateAnswer"};
    $display("phase: releases during requests");
    for (int n = 0; n < count; n++) begin
      int port;
      int word;
      int delay;
      int latency;
      int pick;
      bit error;
      word_t data;
      spy_op_e op;
      string step;
      string target;

      // Freeze a new event, and sometimes read a cell of it first
      freeze_long_event();
      port = long_port();
      word = $urandom_range(0, frag_words[port].size() - 1);
      if ($urandom_range(0, 1) == 1) begin
        spy_request(SpyOpData, port, word);
      end

      // Ask for the same cell, a word further on or behind, or a descriptor word
      op   = SpyOpData;
      pick = random_pct();
      if (pick < 25) begin
        word = (word & ~(CellWords - 1)) | $urandom_range(0, CellWords - 1);
      end else if (pick < 80) begin
        word = $urandom_range(0, frag_words[port].size() - 1);
      end else if (pick < 90) begin
        op = SpyOpLength;
      end else begin
        op = SpyOpInfo;
      end
      word   = word % (1 << SpyWordW);
      delay  = (random_pct() < 50) ? $urandom_range(0, 3) : $urandom_range(4, 80);
      target = (n % 2 == 0) ? steps[(n/2)%5] : "";

      // Send the request and end the freeze after the delay
      check_reads = 1'b0;
      predict(op, port, word, error, data);
      @(negedge clk);
      req_valid = 1'b1;
      req.op = op;
      req.port = SpySelectW'(port);
      req.word = SpyWordW'(word);
      @(negedge clk);
      req_valid = 1'b0;
      latency = 1;
      for (int d = 0; !rsp_valid && (target == "" ? d < delay : dut.state_q.name() != target);
           d++) begin
        @(negedge clk);
        latency++;
      end
      checks++;
      requests_done++;
      if (rsp_valid) begin
        if (rsp.error !== error || rsp.data !== data) begin
          fail($sformatf("answer %h error %b before the release, expected %h error %b", rsp.data,
                         rsp.error, data, error));
        end
        step = "answered";
      end else begin
        step = dut.state_q.name();
        held_at_release = rd_valid;
        frozen = 1'b0;
        model_frozen = 1'b0;
        @(negedge clk);
        if (!rsp_valid || rsp.error !== 1'b1 || rsp.data !== '0) begin
          fail($sformatf("request in %s after %0d cycles answered %b %h error %b at the release",
                         step, latency, rsp_valid, rsp.data, rsp.error));
        end
        error_answers++;
      end
      if (!release_steps.exists(step)) begin
        release_steps[step] = 0;
      end
      release_steps[step]++;

      // Let the reads of the request return before the next freeze
      while (rd_valid || desc_rd_valid || pending_returns.size() > 0 || pending_descs.size() > 0) begin
        @(negedge clk);
      end
      repeat (2) @(negedge clk);
      held_at_release = 1'b0;
      check_reads = 1'b1;
    end

    foreach (release_steps[name]) begin
      $display("  released in %s: %0d", name, release_steps[name]);
    end
    foreach (steps[k]) begin
      checks++;
      if (!release_steps.exists(steps[k])) begin
        fail($sformatf("no release met a request in %s", steps[k]));
      end
    end

    // Reads of the next event are answered as before
    freeze_event();
    random_requests(50);
  endtask

  function automatic void finish_test();
    $display("summary: %0d checks, %0d errors", checks, errors);
    $display("  requests %0d, data words %0d, error answers %0d", requests_done, data_answers,
             error_answers);
    $display("  cell reads %0d, descriptor reads %0d, longest answer %0d cycles", cell_reads,
             desc_reads, latency_max);
    $display("  forward walks %0d, backward restarts %0d, port changes %0d", walks_forward,
             walks_backward, port_changes);
    $display("  link errors met %0d, limit answers %0d", link_errors_met, timeouts);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("freezes=%d", num_freezes)) num_freezes = 6;
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = 300;
    if (!$value$plusargs("grant=%d", grant_pct)) grant_pct = 50;
    if (!$value$plusargs("desc_grant=%d", desc_grant_pct)) desc_grant_pct = 50;
    if (!$value$plusargs("link_errors=%d", link_error_pct)) link_error_pct = 0;
    if (!$value$plusargs("data_errors=%d", data_error_pct)) data_error_pct = 0;
    run_limit = $test$plusargs("limit");
    run_reset = $test$plusargs("reset");
    run_sweep = $test$plusargs("sweep");
    if (!$value$plusargs("releases=%d", num_releases)) num_releases = 0;
    void'($urandom(seed));
    $display("tb_evb_spy: seed %0d, %0d freezes of %0d requests, grant %0d%%/%0d%%", seed,
             num_freezes, num_requests, grant_pct, desc_grant_pct);
    $display("  link errors %0d%% of fragments, data errors %0d per mille of cells",
             link_error_pct, data_error_pct);

    // Start quiet
    cycle = 0;
    errors = 0;
    checks = 0;
    freeze_valid = 1'b0;
    freeze = '0;
    frozen = 1'b0;
    req_valid = 1'b0;
    req = '0;
    check_reads = 1'b1;
    stale_reads = 0;
    stale_descs = 0;
    block_cells = 1'b0;
    block_descs = 1'b0;
    held_at_release = 1'b0;
    model_frozen = 1'b0;
    model_flags = '0;
    event_rec = '0;
    model_clear();
    for (int c = 0; c < NumCells; c++) begin
      cell_order.push_back(c);
    end
    u_clock.start($urandom_range(2, 5));

    // Reads with no event frozen after reset
    $display("phase: reads before any freeze");
    spy_request(SpyOpData, 0, 0, 1'b1);
    spy_request(SpyOpLength, 1, 0);

    freeze_event();
    for (int f = 0; f < num_freezes; f++) begin
      $display("phase: freeze %0d, handle %0d, received %h", f, event_rec.handle,
               event_rec.received);
      if (run_sweep) begin
        sweep_event();
      end
      backward_jumps();
      random_requests(num_requests);
      unfrozen_requests();
    end

    if (run_limit) begin
      limit_requests();
    end
    if (run_reset) begin
      reset_in_walk();
    end
    if (num_releases > 0) begin
      release_requests(num_releases);
    end

    repeat (20) @(negedge clk);
    finish_test();
  end

endmodule
