// Event egress

`include "evb_assert.svh"

module evb_egress
  import evb_pkg::*;
#(
    parameter int unsigned DestIndex = 0,
    parameter int unsigned HeaderDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Event from the scheduler
    input  logic       event_valid_i,
    input  event_rec_t event_i,
    output logic       event_ready_o,

    // Descriptor reads
    output logic    desc_rd_valid_o,
    output port_t   desc_rd_port_o,
    output handle_t desc_rd_handle_o,
    input  logic    desc_rd_ready_i,
    input  logic    desc_return_valid_i,
    input  desc_t   desc_return_i,

    // Cell reads, two lanes in issue order
    output logic         [NumReadSlots-1:0] rd_valid_o,
    output cell_read_t   [NumReadSlots-1:0] rd_o,
    input  logic         [NumReadSlots-1:0] rd_ready_i,
    input  logic         [NumReadSlots-1:0] rd_link_valid_i,
    input  cell_link_t   [NumReadSlots-1:0] rd_link_i,
    input  logic         [NumReadSlots-1:0] rd_return_valid_i,
    input  cell_return_t [NumReadSlots-1:0] rd_return_i,

    // Event stream
    output beat_t      m_tdata_o,
    output beat_keep_t m_tkeep_o,
    output logic       m_tlast_o,
    output logic       m_tvalid_o,
    input  logic       m_tready_i,

    // Class credit of a fragment read with the keep bit
    output logic          credit_valid_o,
    output class_credit_t credit_o,

    // Completion and status
    output logic         done_valid_o,
    output egress_done_t done_o,
    output logic         idle_o,
    output egress_stat_t stat_o
);

  import evb_crc_pkg::*;

  localparam int unsigned MaxEventBeats = 1 + NumPorts * (1 + MaxPayloadWords / BeatWords);
  localparam int unsigned BeatCountW = $clog2(MaxEventBeats + 1);
  localparam int unsigned WordKeepW = BeatBytes / BeatWords;
  localparam int unsigned BeatWordW = $clog2(BeatWords + 1);
  localparam int unsigned MaskWordW = 16;
  localparam logic [BeatWordW-1:0] FullBeatWords = BeatWordW'(BeatWords);

  typedef enum logic [1:0] {
    StHeader,
    StFragHeader,
    StPayload,
    StTrailer
  } state_e;

  typedef logic [BeatCountW-1:0] beat_count_t;
  typedef logic [BeatW+Crc32Width-1:0] crc_inputs_t;

  // Find the inputs that each CRC bit depends on. The update is linear, so the
  // step becomes one balanced XOR tree per bit; the loop form of the function
  // synthesizes to a serial chain far longer than the clock.
  function automatic crc_inputs_t [Crc32Width-1:0] crc_masks();
    crc_inputs_t [Crc32Width-1:0] masks;
    crc_inputs_t unit;
    crc32_t out;
    for (int unsigned j = 0; j < BeatW + Crc32Width; j++) begin
      unit = crc_inputs_t'(1) << j;
      out  = crc32_update256(unit[BeatW+:Crc32Width], unit[BeatW-1:0]);
      for (int unsigned i = 0; i < Crc32Width; i++) begin
        masks[i][j] = out[i];
      end
    end
    return masks;
  endfunction

  localparam crc_inputs_t [Crc32Width-1:0] CrcMasks = crc_masks();

  // The header takes every field but the handle, the keep bit and the later status bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_t header_beat(event_rec_t rec);
    beat_t beat;
    beat = '0;
    beat[0*WordW+:WordW] = {
      EventMarker, FormatVersion, 2'b0, rec.monitored, rec.copy, rec.dest, rec.cls
    };
    beat[1*WordW+:WordW] = rec.event_id;
    beat[2*WordW+:WordW] = WordW'(rec.bcid);
    beat[3*WordW+:WordW] = {MaskWordW'(rec.expected), MaskWordW'(rec.received)};
    beat[4*WordW+:WordW] = WordW'({rec.status.partial, 4'b0});
    return beat;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Event state
  state_e state_q;
  state_e state_d;
  handle_t handle_q;
  class_t cls_q;
  logic copy_q;
  logic partial_q;
  port_mask_t remaining_q;
  port_mask_t remaining_d;
  length_t words_left_q;
  length_t words_left_d;
  logic half_q;
  logic half_d;
  beat_count_t beats_q;
  logic truncated_q;
  logic truncated_d;
  logic mismatch_q;
  logic mismatch_d;
  logic fragment_error_q;
  logic fragment_error_d;
  logic data_error_q;
  logic data_error_d;
  logic accept;
  logic running_q;

  // Events taken ahead of their headers
  logic queued_valid;
  logic queued_empty;
  logic queued_push_ready;
  logic queued_push;
  logic queued_pop;
  event_rec_t queued_head;
  logic [$clog2(HeaderDepth + 1)-1:0] queued_count_unused;
  logic queued_full_unused;
  logic header_valid;
  event_rec_t header_rec;
  logic header_take;

  // Walk interface
  logic frag_valid;
  port_t frag_port;
  desc_t frag_desc;
  logic frag_ready;
  logic cell_valid;
  logic cell_zero;
  cell_data_t cell_data;
  logic cell_ready;
  logic cell_error;
  logic walk_ready;
  logic walk_idle;

  // Output register
  logic out_valid_q;
  beat_t out_data_q;
  beat_keep_t out_keep_q;
  logic out_last_q;
  logic load_ok;
  logic load;
  logic load_counted;
  beat_t beat_d;
  beat_keep_t keep_d;
  logic last_d;
  logic trailer_load;
  logic trailer_fire;

  // Event CRC, one 256-bit step per stage
  logic crc_fresh_q;
  crc32_t crc_q;
  crc32_t crc_next;
  crc32_t crc_event;

  // Payload beat
  logic [BeatWordW-1:0] beat_words;
  logic last_of_frag;
  logic last_of_cell;
  beat_t payload_beat;
  beat_keep_t payload_keep;
  event_status_t final_status;

  // Completion
  logic done_valid_q;
  egress_done_t done_q;
  logic done_error_q;
  egress_done_t finish_q;
  logic finish_error_q;

  // Class credits of kept fragments
  logic walk_credit_valid;
  class_credit_t walk_credit;

  assign accept = event_valid_i && event_ready_o;

  // Take no event while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Take the next event once the walk has every descriptor of the current one
  assign event_ready_o = running_q && queued_push_ready && walk_ready;

  // Frame a taken event at once, or queue it until the trailers ahead of it are loaded
  assign header_valid = queued_valid || accept;
  assign header_rec = queued_valid ? queued_head : event_i;
  assign queued_push = accept && (queued_valid || !header_take);
  assign queued_pop = header_take && queued_valid;

  evb_fifo #(
      .Width($bits(event_rec_t)),
      .Depth(HeaderDepth)
  ) u_header_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queued_push),
      .push_ready_o(queued_push_ready),
      .push_data_i (event_i),
      .pop_valid_o (queued_valid),
      .pop_ready_i (queued_pop),
      .pop_data_o  (queued_head),
      .count_o     (queued_count_unused),
      .full_o      (queued_full_unused),
      .empty_o     (queued_empty)
  );

  // Walk the descriptors and chains of the event
  evb_egress_walk u_walk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (accept),
      .start_handle_i     (event_i.handle),
      .start_cls_i        (event_i.cls),
      .start_received_i   (event_i.received),
      .start_keep_i       (event_i.keep),
      .start_copy_i       (event_i.copy),
      .desc_rd_valid_o    (desc_rd_valid_o),
      .desc_rd_port_o     (desc_rd_port_o),
      .desc_rd_handle_o   (desc_rd_handle_o),
      .desc_rd_ready_i    (desc_rd_ready_i),
      .desc_return_valid_i(desc_return_valid_i),
      .desc_return_i      (desc_return_i),
      .rd_valid_o         (rd_valid_o),
      .rd_o               (rd_o),
      .rd_ready_i         (rd_ready_i),
      .rd_link_valid_i    (rd_link_valid_i),
      .rd_link_i          (rd_link_i),
      .rd_return_valid_i  (rd_return_valid_i),
      .rd_return_i        (rd_return_i),
      .frag_valid_o       (frag_valid),
      .frag_port_o        (frag_port),
      .frag_desc_o        (frag_desc),
      .frag_ready_i       (frag_ready),
      .cell_valid_o       (cell_valid),
      .cell_zero_o        (cell_zero),
      .cell_data_o        (cell_data),
      .cell_ready_i       (cell_ready),
      .cell_error_o       (cell_error),
      .credit_valid_o     (walk_credit_valid),
      .credit_o           (walk_credit),
      .ready_o            (walk_ready),
      .idle_o             (walk_idle)
  );

  // Cut the payload beat from its half cell
  assign beat_words = (words_left_q >= length_t'(BeatWords)) ? FullBeatWords :
      BeatWordW'(words_left_q);
  assign last_of_frag = words_left_q <= length_t'(BeatWords);
  assign last_of_cell = half_q || last_of_frag;

  always_comb begin
    payload_beat = cell_zero ? '0 : (half_q ? cell_data[CellDataW-1:BeatW] : cell_data[BeatW-1:0]);
    payload_keep = '0;
    for (int unsigned w = 0; w < BeatWords; w++) begin
      if (BeatWordW'(w) >= beat_words) begin
        payload_beat[w*WordW+:WordW] = '0;
      end else begin
        payload_keep[w*WordKeepW+:WordKeepW] = '1;
      end
    end
  end

  assign final_status = '{
          partial: partial_q,
          truncated: truncated_q,
          bcid_mismatch: mismatch_q,
          fragment_error: fragment_error_q,
          data_error: data_error_q
      };

  // Choose the next beat and state
  assign load_ok = !out_valid_q || m_tready_i;

  always_comb begin
    state_d = state_q;
    remaining_d = remaining_q;
    words_left_d = words_left_q;
    half_d = half_q;
    truncated_d = truncated_q;
    mismatch_d = mismatch_q;
    fragment_error_d = fragment_error_q;
    data_error_d = data_error_q;
    header_take = 1'b0;
    load = 1'b0;
    load_counted = 1'b0;
    beat_d = '0;
    keep_d = '1;
    last_d = 1'b0;
    frag_ready = 1'b0;
    cell_ready = 1'b0;

    case (state_q)
      // Send the event header from the record alone
      StHeader: begin
        if (load_ok && header_valid) begin
          load = 1'b1;
          load_counted = 1'b1;
          header_take = 1'b1;
          beat_d = header_beat(header_rec);
          remaining_d = header_rec.received;
          truncated_d = 1'b0;
          mismatch_d = 1'b0;
          fragment_error_d = 1'b0;
          data_error_d = 1'b0;
          state_d = (header_rec.received != '0) ? StFragHeader : StTrailer;
        end
      end

      // Send a fragment header and note its flags
      StFragHeader: begin
        if (load_ok && frag_valid) begin
          load = 1'b1;
          load_counted = 1'b1;
          frag_ready = 1'b1;
          beat_d[0*WordW+:WordW] = {FragHeaderMarker, 8'b0, 8'(frag_port)};
          beat_d[1*WordW+:WordW] = {3'b0, frag_desc.stored_words, 3'b0, frag_desc.length};
          beat_d[2*WordW+:WordW] = {11'b0, frag_desc.flags, 4'b0, frag_desc.bcid};
          remaining_d = remaining_q & (remaining_q - 1'b1);
          words_left_d = frag_desc.stored_words;
          half_d = 1'b0;
          truncated_d = truncated_q || frag_desc.flags.truncated;
          mismatch_d = mismatch_q || frag_desc.flags.bcid_mismatch;
          fragment_error_d = fragment_error_q || frag_desc.flags.crc_error ||
              frag_desc.flags.length_error;
          if (frag_desc.stored_words != '0) begin
            state_d = StPayload;
          end else begin
            state_d = (remaining_d != '0) ? StFragHeader : StTrailer;
          end
        end
      end

      // Send payload, two beats per full cell
      StPayload: begin
        if (load_ok && cell_valid) begin
          load = 1'b1;
          load_counted = 1'b1;
          cell_ready = last_of_cell;
          data_error_d = data_error_q || (last_of_cell && cell_error);
          beat_d = payload_beat;
          keep_d = payload_keep;
          half_d = !last_of_cell;
          words_left_d = last_of_frag ? '0 : words_left_q - length_t'(BeatWords);
          if (last_of_frag) begin
            state_d = (remaining_q != '0) ? StFragHeader : StTrailer;
          end
        end
      end

      // Send the trailer right behind the last beat, folding that beat into the CRC here
      StTrailer: begin
        if (load_ok) begin
          load = 1'b1;
          last_d = 1'b1;
          beat_d[0*WordW+:WordW] = {TrailerMarker, 16'b0};
          beat_d[1*WordW+:WordW] = WordW'(final_status);
          beat_d[2*WordW+:WordW] = WordW'(beats_q);
          beat_d[3*WordW+:WordW] = crc32_final(crc_event);
          state_d = StHeader;
        end
      end

      default: state_d = StHeader;
    endcase
  end

  assign trailer_load = (state_q == StTrailer) && load_ok;
  assign trailer_fire = out_valid_q && m_tready_i && out_last_q;

  // Advance the event state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StHeader;
      handle_q         <= '0;
      cls_q            <= '0;
      copy_q           <= 1'b0;
      partial_q        <= 1'b0;
      remaining_q      <= '0;
      words_left_q     <= '0;
      half_q           <= 1'b0;
      beats_q          <= '0;
      truncated_q      <= 1'b0;
      mismatch_q       <= 1'b0;
      fragment_error_q <= 1'b0;
      data_error_q     <= 1'b0;
    end else begin
      state_q          <= state_d;
      remaining_q      <= remaining_d;
      words_left_q     <= words_left_d;
      half_q           <= half_d;
      truncated_q      <= truncated_d;
      mismatch_q       <= mismatch_d;
      fragment_error_q <= fragment_error_d;
      data_error_q     <= data_error_d;
      if (header_take) begin
        handle_q  <= header_rec.handle;
        cls_q     <= header_rec.cls;
        copy_q    <= header_rec.copy;
        partial_q <= header_rec.status.partial;
        beats_q   <= beat_count_t'(1);
      end else if (load_counted) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  // Hold the beat until the destination takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
    end else if (load_ok) begin
      out_valid_q <= load;
      if (load) begin
        out_data_q <= beat_d;
        out_keep_q <= keep_d;
        out_last_q <= last_d;
      end
    end
  end

  // Step the CRC over the beat loaded into the output register in the last cycle
  always_comb begin
    for (int unsigned i = 0; i < Crc32Width; i++) begin
      crc_next[i] = ^({crc_q, out_data_q} & CrcMasks[i]);
    end
  end

  assign crc_event = crc_fresh_q ? crc_next : crc_q;

  // The CRC reads the output register rather than its own copy of the beat, so the output ready
  // reaches one flop here instead of a 256-bit load enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_fresh_q <= 1'b0;
      crc_q       <= crc32_init();
    end else begin
      crc_fresh_q <= load_ok && load_counted;
      if (trailer_load) begin
        crc_q <= crc32_init();
      end else if (crc_fresh_q) begin
        crc_q <= crc_next;
      end
    end
  end

  // Note the finished event at its trailer and report it once the trailer leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q       <= '0;
      finish_error_q <= 1'b0;
      done_valid_q   <= 1'b0;
      done_q         <= '0;
      done_error_q   <= 1'b0;
    end else begin
      if (trailer_load) begin
        finish_q <= '{
            handle: handle_q,
            cls: cls_q,
            copy: copy_q,
            bytes: event_bytes_t'((32'(beats_q) + 1) * BeatBytes)
        };
        finish_error_q <= data_error_q;
      end
      done_valid_q <= trailer_fire;
      if (trailer_fire) begin
        done_q       <= finish_q;
        done_error_q <= finish_error_q;
      end
    end
  end

  // The framing needs no chain heads or cell count
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{frag_desc.head, frag_desc.cells, queued_count_unused, queued_full_unused};
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_tdata_o = out_data_q;
  assign m_tkeep_o = out_keep_q;
  assign m_tlast_o = out_last_q;
  assign m_tvalid_o = out_valid_q;
  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign idle_o = (state_q == StHeader) && queued_empty && walk_idle && !out_valid_q;
  assign stat_o = '{sent: done_valid_q, copy: done_q.copy, cls: done_q.cls, data_error: done_error_q};

  assign credit_valid_o = walk_credit_valid;
  assign credit_o = walk_credit;

  // Check the handshakes and the framing
  `EVB_ASSERT(EventHeld, event_valid_i && !event_ready_o |=> event_valid_i && $stable(event_i))
  `EVB_ASSERT(BeatHeld, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(m_tdata_o) && $stable
                        (m_tkeep_o) && $stable(m_tlast_o))
  `EVB_ASSERT(EventForThisDest, accept && !event_i.copy |-> event_i.dest == dest_t'(DestIndex))
  `EVB_ASSERT(CopyIsMonitored, accept && event_i.copy |-> event_i.monitored)
  `EVB_ASSERT(WalkReadyAtStart, accept |-> walk_ready)
  `EVB_ASSERT(QueuedEventFits, queued_push |-> queued_push_ready)
  `EVB_ASSERT(WalkAheadAtTrailer, trailer_load |-> walk_idle || queued_valid || accept)
  `EVB_ASSERT(CrcClearAtHeader, header_take |-> (crc_q == crc32_init()) && !crc_fresh_q)
  `EVB_ASSERT(OneTrailerOut, trailer_load |-> !(out_valid_q && out_last_q))
  `EVB_ASSERT(KeepOnlyOnPayload, m_tvalid_o && (m_tkeep_o != '1) |-> !m_tlast_o)
  `EVB_ASSERT(BeatsBounded, beats_q <= beat_count_t'(MaxEventBeats))
  `EVB_ASSERT_KNOWN(ControlKnown, {event_ready_o, m_tvalid_o, m_tlast_o, done_valid_o, idle_o})
  `EVB_ASSERT_KNOWN(DataKnown, m_tvalid_o ? {m_tdata_o, m_tkeep_o} : '0)
`ifndef SYNTHESIS
  // Count the kept primaries taken and not yet reported done
  int unsigned kept_primaries_q;
  logic kept_header_q;
  logic kept_finish_q;
  logic kept_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_header_q <= 1'b0;
      kept_finish_q <= 1'b0;
      kept_done_q   <= 1'b0;
    end else begin
      if (header_take) begin
        kept_header_q <= header_rec.keep && !header_rec.copy;
      end
      if (trailer_load) begin
        kept_finish_q <= kept_header_q;
      end
      if (trailer_fire) begin
        kept_done_q <= kept_finish_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_primaries_q <= 0;
    end else begin
      kept_primaries_q <= kept_primaries_q + ((accept && event_i.keep && !event_i.copy) ? 1 : 0) -
          ((done_valid_q && kept_done_q) ? 1 : 0);
    end
  end

  `EVB_ASSERT(CreditOnlyForKeptPrimary, credit_valid_o |-> kept_primaries_q != 0)

  // Keep the record's fragment error of the event being sent
  logic record_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_error_q <= 1'b0;
    end else if (header_take) begin
      record_error_q <= header_rec.status.fragment_error;
    end
  end

  // The trailer and the record read by the spy must agree
  `EVB_ASSERT(TrailerErrorAsRecord, trailer_load |-> fragment_error_q == record_error_q)
`endif

  `EVB_COVER(CopySent, done_valid_o && done_o.copy)
  `EVB_COVER(KeptPrimaryCredit, credit_valid_o)

  `EVB_ASSERT_INIT(BytesFit, (MaxEventBeats + 1) * BeatBytes < (1 << EventBytesW))
  `EVB_ASSERT_INIT(DestInRange, DestIndex < NumDests)

endmodule
