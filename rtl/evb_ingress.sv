// Fragment ingress port

`include "evb_assert.svh"

module evb_ingress
  import evb_pkg::*;
  import evb_ingress_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic run_start_i,

    // Fragment stream
    input  word_t s_tdata_i,
    input  logic  s_tvalid_i,
    input  logic  s_tlast_i,
    output logic  s_tready_o,

    // Header lookup
    output logic        hdr_valid_o,
    output hdr_req_t    hdr_o,
    input  logic        hdr_ready_i,
    input  logic        rsp_valid_i,
    input  hdr_rsp_t    rsp_i,
    input  wake_count_t release_count_i,
    input  wake_count_t accept_count_i,

    // Cell writes
    output logic       cell_valid_o,
    output cell_data_t cell_data_o,
    input  logic       cell_ready_i,
    input  logic       cell_addr_valid_i,
    input  cell_addr_t cell_addr_i,

    // Link writes
    output logic        link_valid_o,
    output link_write_t link_o,
    input  logic        link_ready_i,

    // Descriptor write
    output logic    desc_valid_o,
    output handle_t desc_handle_o,
    output desc_t   desc_o,
    input  logic    desc_ready_i,
    output desc_pending_t desc_pending_o,

    // Fragment close
    output logic        close_valid_o,
    output frag_close_t close_o,

    // Status
    output logic          in_fragment_o,
    output ingress_stat_t stat_o
);

  localparam port_t ThisPort = port_t'(PortIndex);
  localparam length_t MaxLength = length_t'(MaxPayloadWords);
  localparam int unsigned InputW = WordW + 1;
  localparam int unsigned InputCountW = $clog2(InputDepth + 1);

  // Port position and trailer hold
  port_state_e port_state_q;
  port_state_e port_state_d;
  length_t port_left_q;
  length_t port_left_d;
  frag_word2_t port_word2;
  logic port_take;
  logic input_ready;
  logic decided;
  logic hold_q;

  // Input queue
  logic in_valid;
  logic in_pop;
  logic in_last;
  logic in_empty;
  logic in_full;
  word_t in_word;
  logic [InputCountW-1:0] in_count;

  // Parser and lookup
  front_t front_q;
  front_t front_d;
  frag_word0_t word0;
  frag_word2_t word2;
  evb_crc_pkg::crc8_t header_check;
  evb_crc_pkg::crc32_t crc_next;
  logic header_bad;
  logic crc_match;
  logic port_enabled;
  offset_t offset;
  frag_cells_t cell_index;
  logic within_length;
  logic disposed;
  logic beyond_grant;
  logic want_store;
  logic room;
  logic store;
  logic flush;
  logic move;
  logic drop_done;
  logic parse_event;
  ingress_stat_t parse_stat;
  logic wake_hit_q;
  logic expired_q;
  logic prev_valid_q;
  event_id_t prev_id_q;

  // Fragment being finished
  logic back_valid_q;
  logic back_closed_q;
  back_t back_q;
  back_t back_final;
  back_t front_record;
  back_t close_record;
  logic close_back;
  logic close_front;
  logic front_cut;
  logic cells_cut;
  logic answered;
  frag_cells_t grant_now;
  logic desc_done;

  // Packer and tracker
  logic fill_free;
  logic head_valid;
  logic head_back;
  frag_cells_t head_cell;
  cell_data_t head_data;
  logic front_slots;
  logic back_slots;
  logic owner_accepted;
  logic owner_dropped;
  frag_cells_t owner_grant;
  logic head_within;
  logic can_issue;
  logic issue;
  logic discard;
  logic release_head;
  frag_cells_t returned;
  cell_addr_t [NumChains-1:0] heads;
  logic tracker_idle;

  // Close and statistics
  logic close_valid_q;
  ingress_stat_t close_stat_q;
  logic front_stat_valid_q;
  ingress_stat_t front_stat_q;
  logic front_event;
  ingress_stat_t front_event_stat;
  logic stat_free;

  // Follow the word position at the port
  assign port_take  = s_tvalid_i && s_tready_o;
  assign port_word2 = frag_word2_t'(s_tdata_i);
  always_comb begin
    port_state_d = port_state_q;
    port_left_d  = port_left_q;
    if (port_take) begin
      if (s_tlast_i) begin
        port_state_d = PortWord0;
      end else begin
        case (port_state_q)
          PortWord0: port_state_d = PortWord1;
          PortWord1: port_state_d = PortWord2;
          PortWord2: begin
            port_left_d  = port_word2.length;
            port_state_d = (port_word2.length == '0) ? PortTrailer : PortPayload;
          end
          PortPayload: begin
            port_left_d = port_left_q - 1'b1;
            if (port_left_q == length_t'(1)) begin
              port_state_d = PortTrailer;
            end
          end
          default: port_state_d = PortOverrun;
        endcase
      end
    end
  end

  // Hold the due trailer until the header is decided. Once the port has taken the word before
  // the trailer, the parser holds the same fragment, so its record and the response tell.
  assign decided = (front_q.state == FrontDiscard) || (front_q.state == FrontDrain) ||
      ((front_q.state == FrontBody) && disposed) ||
      (answered && (rsp_i.disp != DispRetry));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_state_q <= PortWord0;
      port_left_q  <= '0;
      hold_q       <= 1'b0;
    end else begin
      port_state_q <= port_state_d;
      port_left_q  <= port_left_d;
      hold_q       <= (port_state_d == PortTrailer) && !decided;
    end
  end

  assign s_tready_o = input_ready && !hold_q;

  // Buffer the stream so tready comes from a register
  evb_fifo #(
      .Width(InputW),
      .Depth(InputDepth)
  ) u_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s_tvalid_i && !hold_q),
      .push_ready_o(input_ready),
      .push_data_i ({s_tlast_i, s_tdata_i}),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_pop),
      .pop_data_o  ({in_last, in_word}),
      .count_o     (in_count),
      .full_o      (in_full),
      .empty_o     (in_empty)
  );

  // Decode the header words
  assign word0 = frag_word0_t'(in_word);
  assign word2 = frag_word2_t'(in_word);
  // The header check is linear, so the part over word 1 and word 0 is taken a word early and the
  // part over word 2 is added here. This keeps the CRC-8 to 32 inputs in the word 2 cycle.
  assign header_check = evb_crc_pkg::crc8_header({32'h0, in_word, 8'h0}) ^ front_q.check_partial;
  assign header_bad = front_q.word0_bad || (word2.reserved_high != '0) ||
      (word2.reserved_low != '0) || (word2.length > MaxLength) || (header_check != front_q.check);

  // Step the CRC-32 and compare the trailer
  assign crc_next = evb_crc_pkg::crc32_update32(front_q.crc, in_word);
  assign crc_match = (in_word == evb_crc_pkg::crc32_final(front_q.crc));

  // Place the next payload word
  assign offset = front_q.body_count[OffsetW-1:0];
  assign cell_index = frag_cells_t'(front_q.body_count >> OffsetW);
  assign within_length = front_q.body_count < front_q.length;
  assign disposed = (front_q.lookup == LookupDone);
  assign beyond_grant = disposed && front_q.accepted && (cell_index >= front_q.grant);
  assign want_store = within_length && !(disposed && front_q.dropped) && !beyond_grant;
  assign room = (offset != '0) || fill_free;

  assign port_enabled = cfg_i.port_enable[PortIndex];
  assign stat_free = !front_stat_valid_q || !close_valid_q;

  // Parse words, run the lookup and end fragments
  always_comb begin
    front_d     = front_q;
    in_pop      = 1'b0;
    store       = 1'b0;
    flush       = 1'b0;
    move        = 1'b0;
    drop_done   = 1'b0;
    parse_event = 1'b0;
    parse_stat  = '0;

    // Count cycles since the first retry
    if (front_q.retried && (front_q.retry_time != '1)) begin
      front_d.retry_time = front_q.retry_time + 1'b1;
    end

    // Advance the lookup
    case (front_q.lookup)
      LookupSend: begin
        if (hdr_ready_i) begin
          front_d.lookup = LookupWait;
        end
      end
      LookupWait: begin
        if (rsp_valid_i) begin
          case (rsp_i.disp)
            DispAccept: begin
              front_d.lookup        = LookupDone;
              front_d.accepted      = 1'b1;
              front_d.handle        = rsp_i.handle;
              front_d.event_cls     = rsp_i.cls;
              front_d.grant         = rsp_i.grant;
              front_d.truncated     = rsp_i.truncated;
              front_d.bcid_mismatch = rsp_i.bcid_mismatch;
            end
            DispRetry: begin
              front_d.lookup         = LookupRetry;
              front_d.wake_on_accept = rsp_i.wake_on_accept;
              front_d.wake_count     = rsp_i.wake_count;
              if (!front_q.retried) begin
                front_d.retried    = 1'b1;
                front_d.retry_time = '0;
              end
            end
            default: begin
              front_d.lookup    = LookupDone;
              front_d.dropped   = 1'b1;
              front_d.duplicate = (rsp_i.reason == DropDuplicate);
            end
          endcase
        end
      end
      // A header held for an accept or for agreement is also sent again once the orphan wait
      // has passed since its first retry, in either building mode
      LookupRetry: begin
        if (wake_hit_q || (front_q.wake_on_accept && expired_q)) begin
          front_d.lookup       = LookupSend;
          front_d.wait_expired = front_q.wake_on_accept && expired_q;
        end
      end
      default: ;
    endcase

    // Take the next word
    case (front_q.state)
      FrontIdle: begin
        in_pop = in_valid && (!in_last || stat_free);
        if (in_pop) begin
          front_d           = '0;
          front_d.cls       = word0.cls;
          front_d.check     = word0.check;
          front_d.word0_low = in_word[7:0];
          front_d.word0_bad = (word0.marker != FragMarker) || (word0.reserved != '0);
          front_d.crc       = evb_crc_pkg::crc32_update32(evb_crc_pkg::crc32_init(), in_word);
          if (!port_enabled) begin
            if (in_last) begin
              parse_event        = 1'b1;
              parse_stat.dropped = 1'b1;
            end else begin
              front_d.state = FrontDrain;
            end
          end else if (in_last) begin
            parse_event              = 1'b1;
            parse_stat.framing_error = 1'b1;
          end else begin
            front_d.state = FrontWord1;
          end
          parse_stat.cls = word0.cls;
        end
      end
      FrontWord1: begin
        in_pop = in_valid && (!in_last || stat_free);
        if (in_pop) begin
          front_d.event_id      = in_word;
          front_d.crc           = crc_next;
          front_d.check_partial = evb_crc_pkg::crc8_header({in_word, 32'h0, front_q.word0_low});
          front_d.repeats_id    = prev_valid_q && (prev_id_q == in_word);
          if (in_last) begin
            front_d.state            = FrontIdle;
            parse_event              = 1'b1;
            parse_stat.framing_error = 1'b1;
          end else begin
            front_d.state = FrontWord2;
          end
        end
      end
      FrontWord2: begin
        in_pop = in_valid && (!in_last || stat_free);
        if (in_pop) begin
          front_d.crc        = crc_next;
          front_d.length     = word2.length;
          front_d.bcid       = word2.bcid;
          front_d.bcid_range = (word2.bcid > cfg_i.bcid_max);
          if (in_last) begin
            front_d.state            = FrontIdle;
            parse_event              = 1'b1;
            parse_stat.framing_error = 1'b1;
          end else if (header_bad) begin
            front_d.state = FrontDiscard;
          end else begin
            front_d.state = FrontBody;
            if (front_q.repeats_id) begin
              front_d.lookup    = LookupDone;
              front_d.dropped   = 1'b1;
              front_d.duplicate = 1'b1;
            end else begin
              front_d.lookup = LookupSend;
            end
          end
        end
      end
      FrontBody: begin
        if (!in_last) begin
          in_pop = in_valid && (!want_store || room);
          if (in_pop) begin
            front_d.crc = crc_next;
            store       = want_store;
            if (within_length) begin
              front_d.body_count = front_q.body_count + 1'b1;
              if (offset == '0) begin
                front_d.cells_seen = front_q.cells_seen + 1'b1;
              end
            end else begin
              front_d.overrun = 1'b1;
            end
          end
        end else begin
          in_pop = in_valid;
          if (in_pop) begin
            front_d.crc_error    = !crc_match;
            front_d.length_error = front_q.overrun || (front_q.body_count != front_q.length);
            front_d.state        = FrontEnded;
            flush                = 1'b1;
          end
        end
      end
      FrontDiscard, FrontDrain: begin
        in_pop = in_valid && (!in_last || stat_free);
        if (in_pop && in_last) begin
          front_d.state = FrontIdle;
          parse_event   = 1'b1;
          if (front_q.state == FrontDrain) begin
            parse_stat.dropped = 1'b1;
          end else begin
            parse_stat.framing_error = 1'b1;
          end
        end
      end
      default: ;
    endcase
    if (parse_event && (front_q.state != FrontIdle)) begin
      parse_stat.cls = front_q.cls;
    end

    // Hand an accepted fragment on, or finish a dropped one
    if ((front_d.state == FrontEnded) && (front_d.lookup == LookupDone)) begin
      if (front_d.accepted) begin
        move = !back_valid_q;
      end else begin
        drop_done = !front_slots && stat_free;
      end
    end
    if (move || drop_done) begin
      front_d.state  = FrontIdle;
      front_d.lookup = LookupIdle;
      front_d.closed = 1'b0;
    end else if (close_front) begin
      front_d.closed = 1'b1;
    end
  end

  // Take the grant from the response in the cycle it arrives
  assign answered  = (front_q.lookup == LookupWait) && rsp_valid_i;
  assign grant_now = answered ? rsp_i.grant : front_q.grant;

  // Close the record of the fragment being handed on. A fragment is handed on only after its
  // trailer, so its word and cell counts are taken from the registers to keep the word path short.
  always_comb begin
    cells_cut = front_q.cells_seen > grant_now;
    back_final.handle = front_d.handle;
    back_final.cls = front_q.cls;
    back_final.event_cls = front_d.event_cls;
    back_final.grant = grant_now;
    back_final.cells = cells_cut ? grant_now : front_q.cells_seen;
    back_final.unused = cells_cut ? '0 : grant_now - front_q.cells_seen;
    back_final.stored_words = cells_cut ? (length_t'(grant_now) << OffsetW) : front_q.body_count;
    back_final.length = front_q.length;
    back_final.bcid = front_q.bcid;
    back_final.flags.crc_error = front_d.crc_error;
    back_final.flags.length_error = front_d.length_error;
    back_final.flags.bcid_range = front_q.bcid_range;
    back_final.flags.bcid_mismatch = front_d.bcid_mismatch;
    back_final.flags.truncated = front_d.truncated || cells_cut;
  end

  // Register the parser and the retry wake-up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q      <= '0;
      wake_hit_q   <= 1'b0;
      expired_q    <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_id_q    <= '0;
    end else begin
      front_q <= front_d;
      wake_hit_q <= (front_d.wake_on_accept ? accept_count_i : release_count_i) !=
          front_d.wake_count;
      expired_q <= front_d.retried && (front_d.retry_time >= cfg_i.orphan_wait);

      // Remember the last accepted event ID for the duplicate check
      if (run_start_i) begin
        prev_valid_q <= 1'b0;
      end else if (answered && (rsp_i.disp == DispAccept)) begin
        prev_valid_q <= 1'b1;
        prev_id_q    <= front_q.event_id;
      end
    end
  end

  // Request the lookup
  assign hdr_valid_o = (front_q.lookup == LookupSend);
  always_comb begin
    hdr_o              = '0;
    hdr_o.port         = ThisPort;
    hdr_o.event_id     = front_q.event_id;
    hdr_o.cls          = front_q.cls;
    hdr_o.bcid         = front_q.bcid;
    hdr_o.length       = front_q.length;
    hdr_o.wait_expired = front_q.wait_expired;
  end

  // Pack payload words into cells
  evb_cell_packer u_packer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .store_i       (store),
      .store_word_i  (in_word),
      .store_offset_i(offset),
      .store_cell_i  (cell_index),
      .flush_i       (flush),
      .fill_free_o   (fill_free),
      .retag_i       (move),
      .head_valid_o  (head_valid),
      .head_back_o   (head_back),
      .head_cell_o   (head_cell),
      .head_data_o   (head_data),
      .release_i     (release_head),
      .front_slots_o (front_slots),
      .back_slots_o  (back_slots)
  );

  // Decide what the oldest cell waits for
  always_comb begin
    if (head_back) begin
      owner_accepted = 1'b1;
      owner_dropped  = 1'b0;
      owner_grant    = back_q.grant;
    end else begin
      owner_accepted = disposed && front_q.accepted && !back_valid_q;
      owner_dropped  = disposed && front_q.dropped;
      owner_grant    = front_q.grant;
    end
  end

  assign head_within  = head_cell < owner_grant;
  assign cell_valid_o = head_valid && owner_accepted && head_within && can_issue;
  assign cell_data_o  = head_data;
  assign issue        = cell_valid_o && cell_ready_i;
  assign discard      = head_valid && (owner_dropped || (owner_accepted && !head_within));
  assign release_head = issue || discard;

  // Collect addresses and write the chain links
  evb_chain_tracker u_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_i          (issue),
      .can_issue_o      (can_issue),
      .restart_i        (desc_done),
      .cell_addr_valid_i(cell_addr_valid_i),
      .cell_addr_i      (cell_addr_i),
      .link_valid_o     (link_valid_o),
      .link_o           (link_o),
      .link_ready_i     (link_ready_i),
      .returned_o       (returned),
      .heads_o          (heads),
      .idle_o           (tracker_idle)
  );

  // Write the descriptor once every cell and link is placed
  assign desc_valid_o = back_valid_q && (returned == back_q.cells) && tracker_idle && !back_slots;
  assign desc_done = desc_valid_o && desc_ready_i;
  assign desc_handle_o = back_q.handle;
  always_comb begin
    desc_o              = '0;
    desc_o.head         = heads;
    desc_o.cells        = back_q.cells;
    desc_o.stored_words = back_q.stored_words;
    desc_o.length       = back_q.length;
    desc_o.bcid         = back_q.bcid;
    desc_o.flags        = back_q.flags;
  end

  // Hold the fragment being finished
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_valid_q  <= 1'b0;
      back_closed_q <= 1'b0;
      back_q        <= '0;
    end else if (move) begin
      back_valid_q  <= 1'b1;
      back_closed_q <= front_q.closed;
      back_q        <= back_final;
    end else begin
      if (desc_done) begin
        back_valid_q <= 1'b0;
      end
      if (close_back) begin
        back_closed_q <= 1'b1;
      end
    end
  end

  // Form the record of an ended fragment that waits in front of the back record
  always_comb begin
    front_cut = front_q.cells_seen > front_q.grant;
    front_record.handle = front_q.handle;
    front_record.cls = front_q.cls;
    front_record.event_cls = front_q.event_cls;
    front_record.grant = front_q.grant;
    front_record.cells = front_cut ? front_q.grant : front_q.cells_seen;
    front_record.unused = front_cut ? '0 : front_q.grant - front_q.cells_seen;
    front_record.stored_words = front_cut ? (length_t'(front_q.grant) << OffsetW) :
        front_q.body_count;
    front_record.length = front_q.length;
    front_record.bcid = front_q.bcid;
    front_record.flags.crc_error = front_q.crc_error;
    front_record.flags.length_error = front_q.length_error;
    front_record.flags.bcid_range = front_q.bcid_range;
    front_record.flags.bcid_mismatch = front_q.bcid_mismatch;
    front_record.flags.truncated = front_q.truncated || front_cut;
  end

  // Close a fragment once its trailer is checked, before its last cells are written. The back
  // record closes first, then an ended fragment that waits for it, so a port has at most two
  // closed descriptors not yet written. Both handles are registered for the descriptor banks.
  assign close_back = back_valid_q && !back_closed_q;
  assign close_front = back_valid_q && back_closed_q && !front_q.closed &&
      (front_q.state == FrontEnded) && (front_q.lookup == LookupDone) && front_q.accepted;
  assign close_record = close_back ? back_q : front_record;

  assign close_valid_o = close_back || close_front;
  assign close_o.handle = close_record.handle;
  assign close_o.cls = close_record.event_cls;
  assign close_o.unused_grant = close_record.unused;
  assign close_o.fragment_error = close_record.flags.crc_error || close_record.flags.length_error;

  assign desc_pending_o.back_valid = back_valid_q;
  assign desc_pending_o.back_handle = back_q.handle;
  assign desc_pending_o.front_valid = front_q.closed;
  assign desc_pending_o.front_handle = front_q.handle;

  // Pulse the close statistics a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= 1'b0;
      close_stat_q  <= '0;
    end else begin
      close_valid_q <= close_valid_o;
      if (close_valid_o) begin
        close_stat_q <= '0;
        close_stat_q.accepted <= 1'b1;
        close_stat_q.flagged <= close_record.flags.crc_error ||
            close_record.flags.length_error || close_record.flags.bcid_range ||
            close_record.flags.bcid_mismatch;
        close_stat_q.truncated <= close_record.flags.truncated;
        close_stat_q.cls <= close_record.cls;
      end
    end
  end

  // Queue one fragment-end count behind a close
  always_comb begin
    front_event      = parse_event || drop_done;
    front_event_stat = parse_stat;
    if (drop_done) begin
      front_event_stat           = '0;
      front_event_stat.dropped   = 1'b1;
      front_event_stat.duplicate = front_d.duplicate;
      front_event_stat.cls       = front_d.cls;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_stat_valid_q <= 1'b0;
      front_stat_q       <= '0;
    end else if (front_event) begin
      front_stat_valid_q <= 1'b1;
      front_stat_q       <= front_event_stat;
    end else if (!close_valid_q) begin
      front_stat_valid_q <= 1'b0;
    end
  end

  always_comb begin
    if (close_valid_q) begin
      stat_o = close_stat_q;
    end else if (front_stat_valid_q) begin
      stat_o = front_stat_q;
    end else begin
      stat_o = '0;
    end
  end

  assign in_fragment_o = !in_empty || (front_q.state != FrontIdle) || back_valid_q ||
      close_valid_q || front_stat_valid_q;

  // The configuration fields of other units, the queue status, most header fields at the port
  // and the descriptor fields of the close record are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{cfg_i, rsp_i.port, in_count, in_full, port_word2, close_record.grant,
                    close_record.cells, close_record.stored_words, close_record.length,
                    close_record.bcid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the handshakes
  `EVB_ASSERT(HeaderHeld, hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(hdr_o))
  `EVB_ASSERT(CellHeld, cell_valid_o && !cell_ready_i |=> cell_valid_o && $stable(cell_data_o))
  `EVB_ASSERT(DescHeld, desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable
                        ({desc_handle_o, desc_o}))
  `EVB_ASSERT(DescAfterClose, desc_done |-> back_closed_q || close_back)
  `EVB_ASSERT(FrontClosedBehindBack, front_q.closed |-> back_valid_q || move)
  `EVB_ASSERT(ClosedFrontAccepted, front_q.closed |-> front_q.accepted && (front_q.state == FrontEnded))
  `EVB_ASSERT(ResponseWhileWaiting, rsp_valid_i |-> front_q.lookup == LookupWait)
  `EVB_ASSERT(ResponseForThisPort, rsp_valid_i |-> rsp_i.port == ThisPort)
  `EVB_ASSERT(NoTransferWhileHeld, hold_q |-> !s_tready_o)
  `EVB_ASSERT(TrailerAfterDecision, in_pop && in_last && (front_q.state == FrontBody) &&
                                    !front_q.overrun && !within_length |-> disposed)

  // Check the fragment invariants
  `EVB_ASSERT(NoCellBeforeAccept, cell_valid_o |-> back_valid_q || (disposed && front_q.accepted))
  `EVB_ASSERT(HeaderOnlyWhenEnabled, hdr_valid_o |-> port_enabled)
  `EVB_ASSERT(IdleFrontHasNoLookup, (front_q.state == FrontIdle) |-> front_q.lookup == LookupIdle)
  `EVB_ASSERT(
      HandOnCountsSettled,
      move |-> (front_d.cells_seen == front_q.cells_seen) && (front_d.body_count == front_q.body_count) && (front_d.grant == grant_now))
  `EVB_ASSERT(BackSlotsHaveBack, back_slots |-> back_valid_q)
  `EVB_ASSERT(BackWithinGrant, back_valid_q |-> back_q.cells <= back_q.grant)
  `EVB_ASSERT(StoredWithinCells,
              back_valid_q |-> 32'(back_q.stored_words) <= 32'(back_q.cells) * CellWords)
  `EVB_ASSERT(OneEndPerCycle, $onehot0({stat_o.accepted, stat_o.dropped, stat_o.framing_error}))
  `EVB_ASSERT(InFragmentCoversWork,
              (cell_valid_o || link_valid_o || desc_valid_o || hdr_valid_o) |-> in_fragment_o)
  `EVB_ASSERT_KNOWN(ControlKnown, {s_tready_o, hdr_valid_o, cell_valid_o, link_valid_o,
                                   desc_valid_o, close_valid_o, in_fragment_o})

  // Record the cases the tests must reach
  `EVB_COVER(StallOnPendingLookup, in_valid && !in_pop && (front_q.state == FrontBody) && !disposed)
  `EVB_COVER(RetryResent, (front_q.lookup == LookupRetry) && (front_d.lookup == LookupSend))
  `EVB_COVER(HandOnAtTrailer, move && (front_q.state == FrontBody))
  `EVB_COVER(TruncatedFragment, move && back_final.flags.truncated)
  `EVB_COVER(CloseBeforeDesc, close_back && !desc_done)
  `EVB_COVER(CloseBehindPending, close_front)

  `EVB_ASSERT_INIT(PortInRange, PortIndex < NumPorts)

endmodule
