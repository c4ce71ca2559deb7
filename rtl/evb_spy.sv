// Spy reader

`include "evb_assert.svh"

module evb_spy
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Freeze from the scheduler, and whether an event is frozen
    input logic       freeze_valid_i,
    input event_rec_t freeze_i,
    input logic       frozen_i,

    // Register reads, one at a time
    input  logic     req_valid_i,
    input  spy_req_t req_i,
    output logic     rsp_valid_o,
    output spy_rsp_t rsp_o,

    // Frozen record and the results of the reads since the freeze
    output event_rec_t record_o,
    output spy_flags_t flags_o,

    // Descriptor reads
    output logic    desc_rd_valid_o,
    output port_t   desc_rd_port_o,
    output handle_t desc_rd_handle_o,
    input  logic    desc_rd_ready_i,
    input  logic    desc_return_valid_i,
    input  desc_t   desc_return_i,

    // Cell reads
    output logic         rd_valid_o,
    output cell_read_t   rd_o,
    input  logic         rd_ready_i,
    input  logic         rd_link_valid_i,
    input  cell_link_t   rd_link_i,
    input  logic         rd_return_valid_i,
    input  cell_return_t rd_return_i
);

endmodule
