// Fragment descriptors, links and walker

`include "evb_assert.svh"

module evb_frag_store
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptor writes, one bank per port
    input  port_mask_t                desc_wr_valid_i,
    input  handle_t    [NumPorts-1:0] desc_wr_handle_i,
    input  desc_t      [NumPorts-1:0] desc_wr_i,
    output port_mask_t                desc_wr_ready_o,

    // Descriptor reads by the egresses
    input  logic    [NumDests-1:0] desc_rd_valid_i,
    input  port_t   [NumDests-1:0] desc_rd_port_i,
    input  handle_t [NumDests-1:0] desc_rd_handle_i,
    output logic    [NumDests-1:0] desc_rd_ready_o,
    output logic    [NumDests-1:0] desc_return_valid_o,
    output desc_t   [NumDests-1:0] desc_return_o,

    // Link writes from the ports
    input  port_mask_t                 link_wr_valid_i,
    input  link_write_t [NumPorts-1:0] link_wr_i,
    output port_mask_t                 link_wr_ready_o,

    // Link reads alongside the data reads
    input  logic       [NumReadSlots-1:0] link_rd_valid_i,
    input  cell_addr_t [NumReadSlots-1:0] link_rd_cell_i,
    output link_read_t [NumReadSlots-1:0] link_rd_o,
    output bank_mask_t                    link_block_o,

    // Discard walker
    input  logic                            walk_valid_i,
    input  walk_job_t                       walk_i,
    output logic                            walk_ready_o,
    input  logic                            release_walk_valid_i,
    input  walk_job_t                       release_walk_i,
    output logic                            release_walk_ready_o,
    output logic                            walk_done_valid_o,
    output walk_done_t                      walk_done_o,
    output logic       [NumWalkerFrees-1:0] free_valid_o,
    output cell_free_t [NumWalkerFrees-1:0] free_o,

    // Status
    output logic      idle_o,
    output ecc_stat_t ecc_stat_o
);

  localparam int unsigned NumReaders = NumDests + 1;
  localparam int unsigned WalkerReader = NumDests;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned JobW = $bits(walk_job_t);
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);

  // Descriptor readers, the walker last
  logic       [    NumReaders-1:0] reader_valid;
  port_t      [    NumReaders-1:0] reader_port;
  handle_t    [    NumReaders-1:0] reader_handle;
  logic       [    NumReaders-1:0] reader_ready;
  logic       [    NumReaders-1:0] reader_return_valid;
  desc_t      [    NumReaders-1:0] reader_return;

  // Walker
  logic                            job_valid;
  walk_job_t                       job;
  handle_t                         walk_done_handle;
  logic                            job_ready;
  logic                            job_empty;
  logic       [     JobCountW-1:0] job_count_unused;
  logic                            job_full_unused;
  logic                            walker_desc_valid;
  port_t                           walker_desc_port;
  handle_t                         walker_desc_handle;
  logic       [NumWalkerFrees-1:0] walker_rd_valid;
  cell_addr_t [NumWalkerFrees-1:0] walker_rd_cell;
  bank_mask_t                      walker_rd_banks;
  link_read_t [NumWalkerFrees-1:0] walker_rd;
  bank_mask_t                      walker_block;
  logic                            walker_idle;

  // Link memory
  bank_mask_t                      buffer_banks;
  bank_mask_t                      queue_clear;
  logic                            links_empty;

  // Descriptor banks
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      reader_valid[d]  = desc_rd_valid_i[d];
      reader_port[d]   = desc_rd_port_i[d];
      reader_handle[d] = desc_rd_handle_i[d];
    end
    reader_valid[WalkerReader]  = walker_desc_valid;
    reader_port[WalkerReader]   = walker_desc_port;
    reader_handle[WalkerReader] = walker_desc_handle;
  end

  evb_desc_store #(
      .NumReaders(NumReaders)
  ) u_desc_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (desc_wr_valid_i),
      .wr_handle_i   (desc_wr_handle_i),
      .wr_i          (desc_wr_i),
      .wr_ready_o    (desc_wr_ready_o),
      .rd_valid_i    (reader_valid),
      .rd_port_i     (reader_port),
      .rd_handle_i   (reader_handle),
      .rd_ready_o    (reader_ready),
      .return_valid_o(reader_return_valid),
      .return_o      (reader_return)
  );

  assign desc_rd_ready_o     = reader_ready[NumDests-1:0];
  assign desc_return_valid_o = reader_return_valid[NumDests-1:0];
  assign desc_return_o       = reader_return[NumDests-1:0];

  // Link memory and write queues
  evb_link_store u_link_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_wr_valid_i(link_wr_valid_i),
      .link_wr_i      (link_wr_i),
      .link_wr_ready_o(link_wr_ready_o),
      .link_rd_valid_i(link_rd_valid_i),
      .link_rd_cell_i (link_rd_cell_i),
      .link_rd_o      (link_rd_o),
      .walk_rd_valid_i(walker_rd_valid),
      .walk_rd_cell_i (walker_rd_cell),
      .walk_rd_banks_i(walker_rd_banks),
      .walk_rd_o      (walker_rd),
      .buffer_banks_o (buffer_banks),
      .queue_clear_o  (queue_clear),
      .walker_block_i (walker_block),
      .link_block_o   (link_block_o),
      .empty_o        (links_empty)
  );

  // Walk jobs
  evb_fifo #(
      .Width(JobW),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(walk_valid_i),
      .push_ready_o(walk_ready_o),
      .push_data_i (walk_i),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_ready),
      .pop_data_o  (job),
      .count_o     (job_count_unused),
      .full_o      (job_full_unused),
      .empty_o     (job_empty)
  );

  evb_walker u_walker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid),
      .job_i            (job),
      .job_ready_o      (job_ready),
      .desc_req_valid_o (walker_desc_valid),
      .desc_req_port_o  (walker_desc_port),
      .desc_req_handle_o(walker_desc_handle),
      .desc_req_ready_i (reader_ready[WalkerReader]),
      .desc_ret_valid_i (reader_return_valid[WalkerReader]),
      .desc_ret_i       (reader_return[WalkerReader]),
      .buffer_banks_i   (buffer_banks),
      .queue_clear_i    (queue_clear),
      .rd_valid_o       (walker_rd_valid),
      .rd_cell_o        (walker_rd_cell),
      .rd_banks_o       (walker_rd_banks),
      .rd_i             (walker_rd),
      .walker_block_o   (walker_block),
      .free_valid_o     (free_valid_o),
      .free_o           (free_o),
      .done_valid_o     (walk_done_valid_o),
      .done_handle_o    (walk_done_handle),
      .ecc_stat_o       (ecc_stat_o),
      .idle_o           (walker_idle)
  );

  assign idle_o = job_empty && walker_idle && links_empty;

  // Release walks are not built yet
  assign release_walk_ready_o = 1'b0;
  assign walk_done_o = '{handle: walk_done_handle, held: 1'b0, unreached: '0};

  /* verilator lint_off UNUSEDSIGNAL */
  logic release_unused;
  assign release_unused = ^{release_walk_valid_i, release_walk_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the walk job handshake
  `EVB_ASSERT(WalkJobHeld, walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(walk_i))
  `EVB_ASSERT_KNOWN(ControlKnown, {desc_wr_ready_o, desc_rd_ready_o, desc_return_valid_o,
                                   link_wr_ready_o, link_block_o, walk_ready_o, walk_done_valid_o,
                                   free_valid_o, idle_o})

endmodule
