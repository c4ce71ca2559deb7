// Scheduler event records

`include "evb_assert.svh"

module evb_sched_records
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Opened event with its destination
    input logic      open_valid_i,
    input open_rec_t open_i,
    input dest_t     open_dest_i,

    // Closes as the commit stage registers them, one per slot
    input logic       [NumCommitSlots-1:0] close_valid_i,
    input close_rec_t [NumCommitSlots-1:0] close_i,

    // Class and destination of the closes arriving at the scheduler
    input  handle_t [NumCommitSlots-1:0] arrive_handle_i,
    output class_t  [NumCommitSlots-1:0] arrive_cls_o,
    output dest_t   [NumCommitSlots-1:0] arrive_dest_o,

    // Class and destination of the registered closes
    output class_t [NumCommitSlots-1:0] close_cls_o,
    output dest_t  [NumCommitSlots-1:0] close_dest_o,

    // Record read for a dispatch. The slot handle follows the read by one cycle.
    input  logic          read_valid_i,
    input  handle_t       read_handle_i,
    input  handle_t       slot_handle_i,
    output event_id_t     read_event_id_o,
    output bcid_t         read_bcid_o,
    output port_mask_t    read_received_o,
    output port_mask_t    read_expected_o,
    output event_status_t read_status_o
);

  localparam int unsigned OpenW = EventIdW + BcidW;
  localparam int unsigned CloseW = 2 * NumPorts + $bits(event_status_t);

  typedef struct packed {
    event_id_t event_id;
    bcid_t     bcid;
  } open_fields_t;

  typedef struct packed {
    port_mask_t    received;
    port_mask_t    expected;
    event_status_t status;
  } close_fields_t;

  class_t [NumHandles-1:0] rec_cls_q;
  dest_t [NumHandles-1:0] rec_dest_q;
  logic [NumHandles-1:0] close_slot_q;
  logic read_slot_q;
  open_fields_t open_rdata;
  close_fields_t [NumCommitSlots-1:0] close_rdata;
  close_fields_t read_close;

  // Keep the open fields for the dispatch
  evb_ram_1r1w #(
      .Depth(NumHandles),
      .Width(OpenW)
  ) u_open_ram (
      .clk_i  (clk_i),
      .re_i   (read_valid_i),
      .raddr_i(read_handle_i),
      .rdata_o(open_rdata),
      .we_i   (open_valid_i),
      .waddr_i(open_i.handle),
      .wdata_i(open_fields_t'{event_id: open_i.event_id, bcid: open_i.bcid})
  );

  // Keep the close fields, one memory per commit slot
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_close_ram
    evb_ram_1r1w #(
        .Depth(NumHandles),
        .Width(CloseW)
    ) u_close_ram (
        .clk_i(clk_i),
        .re_i(read_valid_i),
        .raddr_i(read_handle_i),
        .rdata_o(close_rdata[s]),
        .we_i(close_valid_i[s]),
        .waddr_i(close_i[s].handle),
        .wdata_i(close_fields_t
'{received: close_i[s].received, expected: close_i[s].expected, status: close_i[s].status}
        )
    );
  end

  // Record the class, destination and close slot of every handle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_cls_q    <= '0;
      rec_dest_q   <= '0;
      close_slot_q <= '0;
    end else begin
      if (open_valid_i) begin
        rec_cls_q[open_i.handle]  <= open_i.cls;
        rec_dest_q[open_i.handle] <= open_dest_i;
      end
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (close_valid_i[s]) begin
          close_slot_q[close_i[s].handle] <= 1'(s);
        end
      end
    end
  end

  // Look up the arriving and the registered closes
  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      arrive_cls_o[s]  = rec_cls_q[arrive_handle_i[s]];
      arrive_dest_o[s] = rec_dest_q[arrive_handle_i[s]];
      close_cls_o[s]   = rec_cls_q[close_i[s].handle];
      close_dest_o[s]  = rec_dest_q[close_i[s].handle];
    end
  end

  // Take the close fields from the memory of the event's slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
    end else begin
      read_slot_q <= close_slot_q[slot_handle_i];
    end
  end

  assign read_close      = close_rdata[read_slot_q];
  assign read_event_id_o = open_rdata.event_id;
  assign read_bcid_o     = open_rdata.bcid;
  assign read_received_o = read_close.received;
  assign read_expected_o = read_close.expected;
  assign read_status_o   = read_close.status;

  // The record keeps the handle, class, event ID and bunch crossing of an open
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{open_i.hint, open_i.hint_valid, open_i.out_of_order, close_i[0].reason,
                    close_i[0].discard, close_i[NumCommitSlots-1].reason,
                    close_i[NumCommitSlots-1].discard};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the writes
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_close_checks
    for (genvar t = s + 1; t < NumCommitSlots; t++) begin : gen_other
      `EVB_ASSERT(ClosesOfOtherHandles,
                  close_valid_i[s] && close_valid_i[t] |-> close_i[s].handle != close_i[t].handle)
    end
  end
  `EVB_ASSERT_KNOWN(ReadKnown, read_valid_i ? read_handle_i : '0)
  `EVB_ASSERT_INIT(OneSlotBit, NumCommitSlots == 2)

endmodule
