// Fragment descriptors, links and walker

`include "evb_assert.svh"

module evb_frag_store
  import evb_pkg::*;
  import evb_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptor writes, one bank per port
    input  port_mask_t                   desc_wr_valid_i,
    input  handle_t       [NumPorts-1:0] desc_wr_handle_i,
    input  desc_t         [NumPorts-1:0] desc_wr_i,
    output port_mask_t                   desc_wr_ready_o,
    input  desc_pending_t [NumPorts-1:0] desc_pending_i,

    // Descriptor reads by the egresses
    input  logic    [NumDests-1:0] desc_rd_valid_i,
    input  port_t   [NumDests-1:0] desc_rd_port_i,
    input  handle_t [NumDests-1:0] desc_rd_handle_i,
    output logic    [NumDests-1:0] desc_rd_ready_o,
    output logic    [NumDests-1:0] desc_return_valid_o,
    output desc_t   [NumDests-1:0] desc_return_o,

    // Descriptor reads of the spy
    input  logic    spy_desc_rd_valid_i,
    input  port_t   spy_desc_rd_port_i,
    input  handle_t spy_desc_rd_handle_i,
    output logic    spy_desc_rd_ready_o,
    output logic    spy_desc_return_valid_o,
    output desc_t   spy_desc_return_o,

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

  localparam int unsigned NumReaders = NumDests + 2;
  localparam int unsigned WalkerReader = NumDests;
  localparam int unsigned SpyReader = NumDests + 1;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned JobW = $bits(walk_job_t);
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);

  // Descriptor readers, then the walker and the spy
  logic       [    NumReaders-1:0] reader_valid;
  port_t      [    NumReaders-1:0] reader_port;
  handle_t    [    NumReaders-1:0] reader_handle;
  logic       [    NumReaders-1:0] reader_ready;
  logic       [    NumReaders-1:0] reader_return_valid;
  desc_t      [    NumReaders-1:0] reader_return;

  // Walk jobs of the two sources
  logic                            table_valid;
  walk_job_t                       table_job;
  logic                            table_take;
  logic                            table_empty;
  logic       [     JobCountW-1:0] table_count_unused;
  logic                            table_full_unused;
  logic                            release_valid;
  walk_job_t                       release_job;
  logic                            release_take;
  logic                            release_empty;
  logic       [     JobCountW-1:0] release_count_unused;
  logic                            release_full_unused;
  logic                            prefer_release_q;
  logic                            pick_release;

  // Walker
  logic                            job_valid;
  walk_job_t                       job;
  logic                            job_ready;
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
    reader_valid[SpyReader]     = spy_desc_rd_valid_i;
    reader_port[SpyReader]      = spy_desc_rd_port_i;
    reader_handle[SpyReader]    = spy_desc_rd_handle_i;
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
      .pending_i     (desc_pending_i),
      .rd_valid_i    (reader_valid),
      .rd_port_i     (reader_port),
      .rd_handle_i   (reader_handle),
      .rd_ready_o    (reader_ready),
      .return_valid_o(reader_return_valid),
      .return_o      (reader_return)
  );

  assign desc_rd_ready_o         = reader_ready[NumDests-1:0];
  assign desc_return_valid_o     = reader_return_valid[NumDests-1:0];
  assign desc_return_o           = reader_return[NumDests-1:0];

  assign spy_desc_rd_ready_o     = reader_ready[SpyReader];
  assign spy_desc_return_valid_o = reader_return_valid[SpyReader];
  assign spy_desc_return_o       = reader_return[SpyReader];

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

  // Queue the discard jobs of the event table
  evb_fifo #(
      .Width(JobW),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(walk_valid_i),
      .push_ready_o(walk_ready_o),
      .push_data_i (walk_i),
      .pop_valid_o (table_valid),
      .pop_ready_i (table_take),
      .pop_data_o  (table_job),
      .count_o     (table_count_unused),
      .full_o      (table_full_unused),
      .empty_o     (table_empty)
  );

  // Queue the release walks of held events
  evb_fifo #(
      .Width(JobW),
      .Depth(JobDepth)
  ) u_release_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(release_walk_valid_i),
      .push_ready_o(release_walk_ready_o),
      .push_data_i (release_walk_i),
      .pop_valid_o (release_valid),
      .pop_ready_i (release_take),
      .pop_data_o  (release_job),
      .count_o     (release_count_unused),
      .full_o      (release_full_unused),
      .empty_o     (release_empty)
  );

  // Alternate between the two queues while both wait
  assign pick_release = release_valid && (!table_valid || prefer_release_q);
  assign job_valid = table_valid || release_valid;
  assign job = pick_release ? release_job : table_job;
  assign table_take = job_ready && table_valid && !pick_release;
  assign release_take = job_ready && pick_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_release_q <= 1'b0;
    end else if (table_take || release_take) begin
      prefer_release_q <= table_take;
    end
  end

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
      .done_o           (walk_done_o),
      .ecc_stat_o       (ecc_stat_o),
      .idle_o           (walker_idle)
  );

  assign idle_o = table_empty && release_empty && walker_idle && links_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  logic counts_unused;
  assign counts_unused = ^{table_count_unused, table_full_unused, release_count_unused,
                           release_full_unused};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the walk job handshakes and the job sources
  `EVB_ASSERT(WalkJobHeld, walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(walk_i))
  `EVB_ASSERT(ReleaseJobHeld,
              release_walk_valid_i && !release_walk_ready_o |=> release_walk_valid_i && $stable
              (release_walk_i))
  `EVB_ASSERT(OneJobTaken, !(table_take && release_take))
  `EVB_ASSERT(TableTurnAfterRelease, release_take && table_valid |=> table_valid && !pick_release)
  `EVB_ASSERT(ReleaseTurnAfterTable, table_take && release_valid |=> release_valid && pick_release)
  `EVB_COVER(BothJobSourcesWaiting, table_valid && release_valid)
  `EVB_COVER(ReleaseTakenWhileTableWaits, release_take && table_valid)
  `EVB_ASSERT_KNOWN(ControlKnown, {desc_wr_ready_o, desc_rd_ready_o, desc_return_valid_o,
                                   spy_desc_rd_ready_o, spy_desc_return_valid_o, link_wr_ready_o,
                                   link_block_o, walk_ready_o, walk_done_valid_o, free_valid_o,
                                   idle_o})

endmodule
