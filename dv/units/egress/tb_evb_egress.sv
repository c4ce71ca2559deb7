// Egress testbench

module tb_evb_egress;
  import evb_pkg::*;

  import "DPI-C" function int unsigned tb_egress_crc32(
    input int unsigned crc,
    input bit [255:0] beat
  );

  localparam int unsigned Dest = 1;
  localparam int unsigned BufferLatency = 6;
  localparam int unsigned LinkLead = 1;
  localparam int unsigned DescLatency = 3;
  localparam int unsigned TimeoutCycles = 4_000_000;
  localparam int unsigned StuckCycles = 20_000;

  typedef struct {
    beat_t      data;
    beat_keep_t keep;
    logic       last;
    bit         payload;
  } beat_rec_t;

  typedef struct {
    cell_addr_t addr;
    logic       chain_end;
    logic       keep;
    class_t     cls;
  } read_rec_t;

  typedef struct {
    class_credit_t credit;
    int            event_index;
    bit            cut;
  } credit_rec_t;

  typedef struct {
    longint unsigned due;
    cell_link_t      link;
    cell_return_t    ret;
  } return_rec_t;

  typedef struct {
    longint unsigned due;
    desc_t           desc;
  } desc_due_t;

  logic clk;
  logic rst_n;

  // Scheduler side
  logic event_valid;
  event_rec_t event_rec;
  logic event_ready;

  // Descriptor store side
  logic desc_rd_valid;
  port_t desc_rd_port;
  handle_t desc_rd_handle;
  logic desc_rd_ready;
  logic desc_return_valid;
  desc_t desc_return;

  // Buffer side
  logic [NumReadSlots-1:0] rd_valid;
  cell_read_t [NumReadSlots-1:0] rd;
  logic [NumReadSlots-1:0] rd_ready;
  logic [NumReadSlots-1:0] rd_link_valid;
  cell_link_t [NumReadSlots-1:0] rd_link;
  logic [NumReadSlots-1:0] rd_return_valid;
  cell_return_t [NumReadSlots-1:0] rd_return;

  // Output
  beat_t m_tdata;
  beat_keep_t m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic m_tready;
  logic done_valid;
  egress_done_t done;
  logic idle;
  egress_stat_t stat;
  logic credit_valid;
  class_credit_t credit;

  // Test settings
  int seed;
  int num_events;
  bit rate_mode;
  bit gapless;
  bit ideal_memory;
  bit ahead;
  int big_words;
  int reset_event;
  bit reset_pending;
  int tready_pct;
  int rd_ready_pct;
  int desc_ready_pct;
  int max_extra_delay;
  int data_error_pct;
  int link_error_pct;
  int monitor_pct;

  // Models of the buffer and the descriptor store
  cell_data_t cell_mem[int];
  cell_addr_t link_mem[int];
  bit data_error_mem[int];
  bit link_error_mem[int];
  bit cell_used[NumCells];
  desc_t desc_mem[int];
  cell_addr_t event_cells[$];
  int event_cell_counts[$];
  handle_t recent_handles[$];
  int empty_run;

  // Expected traffic
  read_rec_t expected_reads[$];
  port_t expected_desc_ports[$];
  beat_rec_t expected_beats[$];
  egress_done_t expected_done[$];
  bit expected_data_error[$];
  credit_rec_t expected_credits[$];
  int events_made;
  return_rec_t pending_links[$];
  return_rec_t pending_returns[$];
  desc_due_t pending_descs[$];
  longint unsigned last_return_due;
  longint unsigned last_desc_due;

  // Progress
  longint unsigned cycle;
  int errors;
  int events_done;
  longint unsigned beats_seen;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  longint unsigned accept_cycle;
  longint unsigned payload_start_cycle;
  longint unsigned payload_end_cycle;
  bit taken_last_cycle;
  int headers_timed;
  int idle_takes;
  int events_taken;
  int zero_cells;
  int dead_fragments;
  int error_events;
  int copies_made;
  int kept_events;
  int credits_seen;
  int credits_after_cut;

  // Idle output cycles while an event is taken and the output is ready
  int work_events;
  bit startup;
  int startup_idle;
  int startup_idle_max;
  int startups;
  longint unsigned idle_with_work;
  longint unsigned ready_with_work;

  evb_egress #(
      .DestIndex(Dest)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .event_valid_i      (event_valid),
      .event_i            (event_rec),
      .event_ready_o      (event_ready),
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
      .rd_return_i        (rd_return),
      .m_tdata_o          (m_tdata),
      .m_tkeep_o          (m_tkeep),
      .m_tlast_o          (m_tlast),
      .m_tvalid_o         (m_tvalid),
      .m_tready_i         (m_tready),
      .done_valid_o       (done_valid),
      .done_o             (done),
      .idle_o             (idle),
      .stat_o             (stat),
      .credit_valid_o     (credit_valid),
      .credit_o           (credit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Report a mismatch
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("tb_evb_egress: cycle %0d: %s", cycle, what);
    end
  endfunction

  // Stop a run whose output sends no beat while events are due
  // The cycle limit of the run lies millions of cycles away, so a hung output
  // is caught here instead, far beyond the longest stall the tests apply.
  initial begin
    longint unsigned quiet_since;
    quiet_since = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || (m_tvalid && m_tready) || events_done >= num_events) begin
        quiet_since = cycle;
      end else if (cycle - quiet_since > StuckCycles) begin
        fail($sformatf("no output beat for %0d cycles, %0d of %0d events done", StuckCycles,
                       events_done, num_events));
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
  end

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Draw a free cell address at random
  function automatic cell_addr_t new_cell();
    int unsigned index;
    if (event_cells.size() >= NumCells) begin
      fail("no free cell left in the buffer model");
      return '0;
    end
    do begin
      index = $urandom_range(NumCells - 1);
    end while (cell_used[index]);
    cell_used[index] = 1'b1;
    event_cells.push_back(cell_addr_t'(index));
    return cell_addr_t'(index);
  endfunction

  // Draw a payload length with short and long fragments both common
  function automatic int unsigned draw_words();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(16);
      1: return $urandom_range(64, 17);
      2: return $urandom_range(512, 65);
      default: return $urandom_range(MaxPayloadWords, 513);
    endcase
  endfunction

  // Append one beat before the trailer and fold it into the CRC
  function automatic void expect_beat(beat_t data, beat_keep_t keep, bit payload,
                                      ref int unsigned crc, ref int unsigned beats);
    beat_rec_t rec;
    rec.data = data;
    rec.keep = keep;
    rec.last = 1'b0;
    rec.payload = payload;
    expected_beats.push_back(rec);
    crc = tb_egress_crc32(crc, data);
    beats++;
  endfunction

  // Build one event in the models and queue everything it should produce
  function automatic event_rec_t make_event(bit big);
    event_rec_t ev;
    int cells_before;
    int unsigned crc;
    int unsigned beats;
    beat_t beat;
    bit data_error;
    bit trunc;
    bit mismatch;
    bit frag_error;
    event_status_t status;
    beat_rec_t trailer;
    egress_done_t done_rec;

    cells_before = event_cells.size();

    // Keep the descriptors of the events still in flight
    do begin
      ev.handle = handle_t'($urandom);
    end while (ev.handle inside {recent_handles});
    recent_handles.push_back(ev.handle);
    if (recent_handles.size() > 3) recent_handles.pop_front();
    ev.event_id = $urandom;
    ev.cls = class_t'($urandom);
    ev.dest = dest_t'(Dest);
    ev.bcid = bcid_t'($urandom);
    ev.received = big ? '1 : port_mask_t'($urandom);
    if (!big && chance(5)) begin
      ev.received = '0;
    end

    // The output keeps four events ahead, so a gapless run allows two events without fragments in
    // a row, each of only two beats
    if (gapless && empty_run >= 2) begin
      while (ev.received == '0) ev.received = port_mask_t'($urandom);
    end
    empty_run = (ev.received == '0) ? empty_run + 1 : 0;
    ev.expected = ev.received | port_mask_t'($urandom);
    ev.status = '0;
    ev.status.partial = (ev.expected != ev.received) && chance(50);

    // A copy carries its primary's destination, any of the four. A monitored primary stays here.
    ev.copy = 1'b0;
    ev.monitored = 1'b0;
    ev.keep = 1'b0;
    if (chance(monitor_pct)) begin
      ev.monitored = 1'b1;
      ev.copy = chance(60);
      ev.keep = chance(70);
      if (ev.copy) begin
        ev.dest = dest_t'($urandom);
      end
    end
    if (ev.copy) copies_made++;
    if (ev.keep && !ev.copy) kept_events++;

    crc = 0;
    beats = 0;
    data_error = 0;
    trunc = 0;
    mismatch = 0;
    frag_error = 0;

    // Event header
    beat = '0;
    beat[31:0] = {EventMarker, FormatVersion, 2'b0, ev.monitored, ev.copy, ev.dest, ev.cls};
    beat[63:32] = ev.event_id;
    beat[95:64] = 32'(ev.bcid);
    beat[127:96] = {16'(ev.expected), 16'(ev.received)};
    beat[159:128] = {27'b0, ev.status.partial, 4'b0};
    expect_beat(beat, '1, 1'b0, crc, beats);

    for (int p = 0; p < NumPorts; p++) begin
      desc_t desc;
      int unsigned words;
      int unsigned cells;
      int dead_from;
      cell_addr_t addrs[$];
      if (!ev.received[p]) begin
        continue;
      end
      expected_desc_ports.push_back(port_t'(p));

      // Fragment and its cells. A fragment is cut to the cells that are still free, because the
      // output keeps several events ahead and the reduced build has cells for one largest event.
      words = big ? big_words : draw_words();
      if (words > (NumCells - event_cells.size()) * CellWords) begin
        words = (NumCells - event_cells.size()) * CellWords;
      end
      cells = (words + CellWords - 1) / CellWords;
      desc = '0;
      desc.cells = frag_cells_t'(cells);
      desc.stored_words = length_t'(words);
      desc.length = chance(90) ? length_t'(words) : length_t'($urandom_range(MaxPayloadWords));
      desc.bcid = bcid_t'($urandom);
      if (!big && chance(20)) begin
        desc.flags = frag_flags_t'($urandom);
      end
      addrs = {};
      for (int unsigned k = 0; k < cells; k++) begin
        cell_data_t data;
        addrs.push_back(new_cell());
        for (int unsigned w = 0; w < CellWords; w++) begin
          data[w*32+:32] = (k * CellWords + w < words) ? $urandom : 32'h0;
        end
        cell_mem[addrs[k]] = data;
        data_error_mem[addrs[k]] = !big && ($urandom_range(999) < data_error_pct);
        link_error_mem[addrs[k]] = !big && (k + NumChains < cells) &&
            ($urandom_range(999) < link_error_pct);
        link_mem[addrs[k]] = cell_addr_t'($urandom);
      end
      for (int unsigned k = 0; k + NumChains < cells; k++) begin
        link_mem[addrs[k]] = addrs[k+NumChains];
      end
      for (int unsigned c = 0; c < NumChains; c++) begin
        desc.head[c] = (c < cells) ? addrs[c] : cell_addr_t'($urandom);
      end
      desc_mem[{ev.handle, port_t'(p)}] = desc;

      // A kept primary returns the descriptor's whole count to its class, reached or not
      if (ev.keep && !ev.copy) begin
        credit_rec_t credit_rec;
        credit_rec.credit.cls = ev.cls;
        credit_rec.credit.cells = frag_cells_t'(cells);
        credit_rec.event_index = events_made;
        credit_rec.cut = 1'b0;
        expected_credits.push_back(credit_rec);
      end

      // A broken link leaves the rest of the fragment unreachable
      dead_from = cells;
      for (int unsigned k = 0; k < cells; k++) begin
        if (link_error_mem[addrs[k]] && int'(k + NumChains) < dead_from) begin
          dead_from = k + NumChains;
        end
      end
      if (dead_from < int'(cells)) begin
        dead_fragments++;
        zero_cells += cells - dead_from;
        if (ev.keep && !ev.copy) begin
          expected_credits[$].cut = 1'b1;
        end
      end
      for (int k = 0; k < dead_from; k++) begin
        read_rec_t rec;
        rec.addr = addrs[k];
        rec.chain_end = (k + NumChains >= cells);
        rec.keep = ev.keep;
        rec.cls = ev.cls;
        expected_reads.push_back(rec);
        if (data_error_mem[addrs[k]] || (link_error_mem[addrs[k]] && !rec.chain_end)) begin
          data_error = 1;
        end
      end

      // Fragment header
      beat = '0;
      beat[31:0] = {FragHeaderMarker, 8'b0, 8'(p)};
      beat[63:32] = {3'b0, desc.stored_words, 3'b0, desc.length};
      beat[95:64] = {11'b0, desc.flags, 4'b0, desc.bcid};
      expect_beat(beat, '1, 1'b0, crc, beats);
      trunc |= desc.flags.truncated;
      mismatch |= desc.flags.bcid_mismatch;
      frag_error |= desc.flags.crc_error | desc.flags.length_error;

      // Payload, eight words per beat
      for (int unsigned b = 0; b < (words + BeatWords - 1) / BeatWords; b++) begin
        beat_keep_t  keep;
        int unsigned cell_index;
        beat = '0;
        keep = '0;
        cell_index = b / 2;
        for (int unsigned w = 0; w < BeatWords; w++) begin
          int unsigned index;
          index = b * BeatWords + w;
          if (index < words) begin
            keep[w*4+:4] = 4'hF;
            if (int'(cell_index) < dead_from) begin
              beat[w*32+:32] = cell_mem[addrs[cell_index]][(index%CellWords)*32+:32];
            end
          end
        end
        expect_beat(beat, keep, 1'b1, crc, beats);
      end
    end

    // The record carries the fragment error of the received fragments, as the table closes it
    ev.status.fragment_error = frag_error;

    // Trailer
    status = '0;
    status.partial = ev.status.partial;
    status.truncated = trunc;
    status.bcid_mismatch = mismatch;
    status.fragment_error = frag_error;
    status.data_error = data_error;
    trailer.data = '0;
    trailer.data[31:0] = {TrailerMarker, 16'b0};
    trailer.data[63:32] = 32'(status);
    trailer.data[95:64] = beats;
    trailer.data[127:96] = crc;
    trailer.keep = '1;
    trailer.last = 1'b1;
    trailer.payload = 1'b0;
    expected_beats.push_back(trailer);

    done_rec.handle = ev.handle;
    done_rec.cls = ev.cls;
    done_rec.copy = ev.copy;
    done_rec.bytes = event_bytes_t'((beats + 1) * BeatBytes);
    expected_done.push_back(done_rec);
    expected_data_error.push_back(data_error);
    if (data_error) begin
      error_events++;
    end
    event_cell_counts.push_back(event_cells.size() - cells_before);
    events_made++;
    return ev;
  endfunction

  // Release the cells of the oldest event, or of every event
  function automatic void free_event_cells(bit all);
    int count;
    count = all ? event_cells.size() : event_cell_counts.pop_front();
    repeat (count) begin
      cell_addr_t addr;
      addr = event_cells.pop_front();
      cell_used[addr] = 1'b0;
      cell_mem.delete(addr);
      link_mem.delete(addr);
    end
    if (all) event_cell_counts = {};
  endfunction

  // Check one output beat against the expected one
  function automatic void check_beat();
    beat_rec_t exp;
    if (expected_beats.size() == 0) begin
      fail("beat with none expected");
      return;
    end
    exp = expected_beats.pop_front();
    if (m_tdata !== exp.data || m_tkeep !== exp.keep || m_tlast !== exp.last) begin
      fail($sformatf(
           "beat mismatch: got %h keep %h last %b, expected %h keep %h last %b",
           m_tdata,
           m_tkeep,
           m_tlast,
           exp.data,
           exp.keep,
           exp.last
           ));
    end
  endfunction

  // Serve the descriptor and cell reads and watch the outputs
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Descriptor reads, returned in order
      if (desc_rd_valid && desc_rd_ready) begin
        desc_due_t due;
        if (expected_desc_ports.size() == 0) begin
          fail("descriptor read with none expected");
        end else begin
          port_t port;
          port = expected_desc_ports.pop_front();
          if (desc_rd_port !== port) begin
            fail($sformatf("descriptor read of port %0d, expected %0d", desc_rd_port, port));
          end
        end
        due.due = cycle + DescLatency + (ideal_memory ? 0 : $urandom_range(max_extra_delay));
        if (due.due <= last_desc_due) begin
          due.due = last_desc_due + 1;
        end
        last_desc_due = due.due;
        due.desc = desc_mem[{desc_rd_handle, desc_rd_port}];
        pending_descs.push_back(due);
      end
      desc_return_valid <= 1'b0;
      desc_return <= desc_t'($urandom);
      if (pending_descs.size() != 0 && pending_descs[0].due == cycle + 1) begin
        desc_return_valid <= 1'b1;
        desc_return <= pending_descs.pop_front().desc;
      end
      desc_rd_ready <= ideal_memory || chance(desc_ready_pct);

      // Cell reads, the link and then the cell returned in order after the buffer latency. The
      // two reads of one grant come back together.
      begin
        longint unsigned grant_due;
        grant_due = 0;
        for (int l = 0; l < NumReadSlots; l++) begin
          if (rd_valid[l] && rd_ready[l] && rd_valid[0] && rd_ready[0]) begin
            return_rec_t ret;
            if (expected_reads.size() == 0) begin
              fail("cell read with none expected");
            end else begin
              read_rec_t exp;
              exp = expected_reads.pop_front();
              if (rd[l].addr !== exp.addr || rd[l].chain_end !== exp.chain_end ||
                  rd[l].cls !== exp.cls || rd[l].keep !== exp.keep) begin
                fail($sformatf(
                     "cell read lane %0d %h end %b keep %b cls %0d, expected %h end %b keep %b",
                     l,
                     rd[l].addr,
                     rd[l].chain_end,
                     rd[l].keep,
                     rd[l].cls,
                     exp.addr,
                     exp.chain_end,
                     exp.keep
                     ));
              end
            end
            if (l == 0) begin
              grant_due = cycle + BufferLatency - LinkLead +
                  (ideal_memory ? 0 : $urandom_range(max_extra_delay));
              if (grant_due <= last_return_due) begin
                grant_due = last_return_due + 1;
              end
              last_return_due = grant_due;
            end
            ret.due = grant_due;
            ret.ret.data = cell_mem.exists(rd[l].addr) ? cell_mem[rd[l].addr] :
                cell_data_t'($urandom);
            ret.link.next = (!rd[l].chain_end && link_mem.exists(rd[l].addr)) ?
                link_mem[rd[l].addr] : cell_addr_t'($urandom);
            ret.ret.data_error = data_error_mem.exists(rd[l].addr) && data_error_mem[rd[l].addr];
            ret.link.link_error = !rd[l].chain_end && link_error_mem.exists(rd[l].addr) &&
                link_error_mem[rd[l].addr];
            ret.ret.link_error = ret.link.link_error;
            pending_links.push_back(ret);
          end
        end
      end

      // Return up to two links, each cell a cycle after its link
      rd_link_valid <= '0;
      rd_link <= {$urandom, $urandom};
      rd_return_valid <= '0;
      for (int l = 0; l < NumReadSlots; l++) begin
        rd_return[l] <= cell_return_t'({$urandom, $urandom});
      end
      for (int l = 0; l < NumReadSlots; l++) begin
        if (pending_links.size() != 0 && pending_links[0].due == cycle + 1) begin
          return_rec_t ret;
          ret = pending_links.pop_front();
          rd_link_valid[l] <= 1'b1;
          rd_link[l] <= ret.link;
          ret.due = ret.due + LinkLead;
          pending_returns.push_back(ret);
        end
        if (pending_returns.size() != 0 && pending_returns[0].due == cycle + 1) begin
          rd_return_valid[l] <= 1'b1;
          rd_return[l] <= pending_returns.pop_front().ret;
        end
      end
      begin
        logic head_ready;
        head_ready = ideal_memory || chance(rd_ready_pct);
        rd_ready <= {head_ready && (ideal_memory || chance(rd_ready_pct)), head_ready};
      end

      // Expect the event header on the output in the cycle after an idle egress takes the event
      if (taken_last_cycle) begin
        headers_timed++;
        if (!m_tvalid) fail("no header beat in the cycle after the event was taken");
      end
      taken_last_cycle = event_valid && event_ready && idle;
      if (taken_last_cycle) idle_takes++;
      if (event_valid && event_ready) events_taken++;

      // Count idle cycles while ready with an event taken, apart from the start after an idle
      // egress takes an event. The start lasts until the first payload beat, because events or
      // fragments with no payload ahead of it cannot hide the first descriptor and cell reads.
      if (m_tready && !m_tvalid && work_events > 0) begin
        if (startup) begin
          startup_idle++;
        end else begin
          idle_with_work++;
          if (ideal_memory && idle_with_work <= 5) begin
            fail("output idle while ready with an event taken");
          end
        end
      end
      if (m_tready && work_events > 0) ready_with_work++;
      if (m_tvalid && m_tready) begin
        if (startup && expected_beats.size() != 0 && expected_beats[0].payload) begin
          startup = 0;
          if (startup_idle > startup_idle_max) startup_idle_max = startup_idle;
        end
        if (m_tlast) work_events--;
      end
      if (event_valid && event_ready) begin
        if (work_events == 0) begin
          startup = 1;
          startup_idle = 0;
          startups++;
        end
        work_events++;
      end

      // Output beats
      if (m_tvalid && m_tready) begin
        check_beat();
        if (beats_seen == 0) begin
          first_beat_cycle = cycle;
        end
        if (beats_seen == 2) begin
          payload_start_cycle = cycle;
        end
        if (!m_tlast) begin
          payload_end_cycle = cycle;
        end
        beats_seen++;
        last_beat_cycle = cycle;
      end
      m_tready <= rate_mode || chance(tready_pct);

      // Class credits, in fragment order and before their event is done
      if (credit_valid) begin
        credits_seen++;
        if (expected_credits.size() == 0) begin
          fail($sformatf("credit %p with none expected", credit));
        end else begin
          credit_rec_t exp;
          exp = expected_credits.pop_front();
          if (credit !== exp.credit) begin
            fail($sformatf("credit %p, expected %p", credit, exp.credit));
          end
          if (exp.event_index < events_done) begin
            fail($sformatf("credit of event %0d after its done", exp.event_index));
          end
          if (exp.cut) begin
            credits_after_cut++;
          end
        end
      end

      // Completion
      if (done_valid) begin
        egress_done_t exp;
        bit exp_error;
        if (expected_done.size() == 0) begin
          fail("done with none expected");
        end else begin
          exp = expected_done.pop_front();
          exp_error = expected_data_error.pop_front();
          if (done !== exp) begin
            fail($sformatf("done %p, expected %p", done, exp));
          end
          if (!stat.sent || stat.cls !== exp.cls || stat.copy !== exp.copy ||
              stat.data_error !== exp_error) begin
            fail($sformatf("statistics %p", stat));
          end
        end
        events_done++;
        free_event_cells(0);
        if (events_done % 20 == 0 || rate_mode) begin
          $display("tb_evb_egress: %0d of %0d events done at cycle %0d, %0d beats", events_done,
                   num_events, cycle, beats_seen);
        end
      end else if (stat.sent) begin
        fail("statistics pulse without done");
      end
    end
  end

  // Drop the offer and scramble its record
  task automatic withdraw_offer();
    event_valid <= 1'b0;
    event_rec   <= event_rec_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // Offer the events one by one
  initial begin
    bit wait_done;
    bit offer_held;
    int unsigned gap;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", num_events)) num_events = 100;
    rate_mode = $test$plusargs("rate");
    gapless = $test$plusargs("gapless");
    ideal_memory = rate_mode || gapless;
    ahead = $test$plusargs("ahead");
    if (!$value$plusargs("words=%d", big_words)) big_words = MaxPayloadWords;
    if (!$value$plusargs("tready=%d", tready_pct)) tready_pct = 70;
    if (!$value$plusargs("rd_ready=%d", rd_ready_pct)) rd_ready_pct = 80;
    if (!$value$plusargs("desc_ready=%d", desc_ready_pct)) desc_ready_pct = 70;
    if (!$value$plusargs("delay=%d", max_extra_delay)) max_extra_delay = 6;
    if (!$value$plusargs("data_errors=%d", data_error_pct)) data_error_pct = 0;
    if (!$value$plusargs("link_errors=%d", link_error_pct)) link_error_pct = 0;
    if (!$value$plusargs("monitor=%d", monitor_pct)) monitor_pct = 0;
    if (rate_mode && !ahead) num_events = 1;
    reset_event   = $test$plusargs("reset") ? num_events / 2 : -1;
    reset_pending = 0;
    void'($urandom(seed));
    $display(
        "tb_evb_egress: seed %0d, %0d events, rate %0d, ahead %0d, tready %0d%%, errors per mille %0d/%0d",
        seed, num_events, rate_mode, ahead, tready_pct, data_error_pct, link_error_pct);

    cycle = 0;
    taken_last_cycle = 0;
    headers_timed = 0;
    idle_takes = 0;
    events_taken = 0;
    errors = 0;
    offer_held = 0;
    events_done = 0;
    beats_seen = 0;
    last_return_due = 0;
    last_desc_due = 0;
    zero_cells = 0;
    dead_fragments = 0;
    error_events = 0;
    copies_made = 0;
    kept_events = 0;
    credits_seen = 0;
    credits_after_cut = 0;
    events_made = 0;
    work_events = 0;
    empty_run = 0;
    startup = 0;
    startup_idle = 0;
    startup_idle_max = 0;
    startups = 0;
    idle_with_work = 0;
    ready_with_work = 0;
    event_valid = 1'b0;
    event_rec = '0;
    desc_rd_ready = 1'b0;
    desc_return_valid = 1'b0;
    desc_return = '0;
    rd_ready = '0;
    rd_link_valid = '0;
    rd_link = '0;
    rd_return_valid = '0;
    rd_return = '0;
    m_tready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < num_events; n++) begin
      event_rec_t ev;
      ev = make_event(rate_mode);
      if (reset_pending) begin
        // Release the reset and offer the event in the first cycle after it
        @(negedge clk);
        rst_n = 1'b1;
        event_valid = 1'b1;
        event_rec = ev;
        reset_pending = 0;
      end else begin
        gap = (rate_mode || gapless) ? 0 : $urandom_range(3);
        if (gap != 0 && offer_held) begin
          withdraw_offer();
        end
        repeat (gap) @(posedge clk);
        event_valid <= 1'b1;
        event_rec   <= ev;
      end
      do begin
        @(posedge clk);
      end while (!event_ready);
      if (n == 0) begin
        accept_cycle = cycle;
      end

      // Keep the offer up while the next event may follow at once, and drop it otherwise. The
      // offer signals get at most one nonblocking write per time step, because Verilator commits
      // two writes from this process in source order rather than in the order they ran.
      offer_held = ahead && (n != reset_event) && (n + 1 < num_events);
      if (!offer_held) begin
        withdraw_offer();
      end

      // Reset in the middle of one event and forget what it would have sent
      if (n == reset_event) begin
        repeat ($urandom_range(300, 20)) @(posedge clk);
        $display("tb_evb_egress: reset during event %0d at cycle %0d", n, cycle);
        rst_n <= 1'b0;
        @(posedge clk);
        expected_reads = {};
        expected_desc_ports = {};
        expected_beats = {};
        expected_done = {};
        expected_data_error = {};
        expected_credits = {};
        pending_links = {};
        pending_returns = {};
        pending_descs = {};
        free_event_cells(1);
        events_done  = n + 1;
        events_taken = n + 1;
        work_events  = 0;
        startup      = 0;
        rd_link_valid     <= '0;
        rd_return_valid   <= '0;
        desc_return_valid <= 1'b0;
        repeat (3) @(posedge clk);
        if (m_tvalid || rd_valid != '0 || desc_rd_valid || event_ready) begin
          fail("outputs active in reset");
        end
        reset_pending = 1;
        continue;
      end

      // Offer the next event at once when ahead, or after this one is done
      wait_done = !ahead;
      while (wait_done) begin
        @(posedge clk);
        wait_done = (events_done <= n) && (cycle < TimeoutCycles);
      end
    end
    while (events_done < num_events && cycle < TimeoutCycles) @(posedge clk);
    repeat (20) @(posedge clk);

    // Final checks
    if (cycle >= TimeoutCycles) fail("timed out");
    if (expected_beats.size() != 0) fail($sformatf("%0d beats missing", expected_beats.size()));
    if (expected_reads.size() != 0) fail($sformatf("%0d reads missing", expected_reads.size()));
    if (expected_done.size() != 0) fail("done missing");
    if (expected_credits.size() != 0) begin
      fail($sformatf("%0d credits missing", expected_credits.size()));
    end
    if (monitor_pct != 0) begin
      $display("tb_evb_egress: %0d copies, %0d kept primaries, %0d credits, %0d after a cut",
               copies_made, kept_events, credits_seen, credits_after_cut);
      if (copies_made == 0 || kept_events == 0 || credits_seen == 0) begin
        fail("the run made no copy, no kept primary or no credit");
      end
      if (link_error_pct != 0 && credits_after_cut == 0) begin
        fail("no kept fragment was credited after a broken link");
      end
    end
    if (!idle) fail("egress not idle at the end");
    $display("tb_evb_egress: %0d header beats offered in the cycle after their event was taken",
             headers_timed);
    if (headers_timed < idle_takes || (!ahead && headers_timed < events_done)) begin
      fail($sformatf("header timed on %0d of %0d events", headers_timed, events_done));
    end
    $display(
        "tb_evb_egress: %0d events, %0d beats, %0d with data errors, %0d fragments cut, %0d cells zero-filled",
        events_done, beats_seen, error_events, dead_fragments, zero_cells);
    $display(
        "tb_evb_egress: %0d idle output cycles of %0d ready with an event taken, %0d starts from idle with at most %0d idle cycles each",
        idle_with_work, ready_with_work, startups, startup_idle_max);
    if (ideal_memory && idle_with_work != 0) begin
      fail($sformatf("%0d idle output cycles while ready with an event taken", idle_with_work));
    end
    if (rate_mode) begin
      real rate;
      real rate_from_accept;
      rate = real'((beats_seen - 3) * BeatBytes) / real'(payload_end_cycle - payload_start_cycle + 1);
      rate_from_accept = real'(beats_seen * BeatBytes) / real'(last_beat_cycle - accept_cycle);
      $display("tb_evb_egress: first beat %0d cycles after the event was taken",
               first_beat_cycle - accept_cycle);
      $display(
          "tb_evb_egress: %0d beats, output rate %0.2f B per cycle from the first payload beat to the last beat before the trailer, %0.2f B per cycle from accept to trailer (target 32)",
          beats_seen, rate, rate_from_accept);
      if (rate < 31.9) fail($sformatf("output rate %0.2f B per cycle is below 32", rate));
    end
    if (rate_mode && ahead) begin
      longint unsigned span;
      longint unsigned gaps;
      span = last_beat_cycle - payload_start_cycle + 1;
      gaps = span - (beats_seen - 2);
      $display(
          "tb_evb_egress: %0d events back to back, %0d beats in %0d cycles from the first payload beat, %0d idle",
          events_done, beats_seen - 2, span, gaps);
      if (gaps != 0) begin
        fail($sformatf("%0d idle output cycles after the first payload beat", gaps));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
