// Brandenburg-EVB top level

`include "evb_assert.svh"

module evb_top
  import evb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fragment inputs
    input  word_t      [NumPorts-1:0] frag_tdata_i,
    input  port_mask_t                frag_tvalid_i,
    input  port_mask_t                frag_tlast_i,
    output port_mask_t                frag_tready_o,

    // Trigger accepts
    input  logic [TrigW-1:0] trig_tdata_i,
    input  logic             trig_tvalid_i,
    output logic             trig_tready_o,

    // Event outputs
    output beat_t      [NumDests-1:0] evt_tdata_o,
    output beat_keep_t [NumDests-1:0] evt_tkeep_o,
    output logic       [NumDests-1:0] evt_tlast_o,
    output logic       [NumDests-1:0] evt_tvalid_o,
    input  logic       [NumDests-1:0] evt_tready_i,

    // Trigger throttle
    output logic       busy_o,
    output busy_mask_t busy_cause_o,

    // APB4 registers
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  // Reset and configuration
  logic rst_n;
  logic trig_rst_n;
  port_mask_t port_rst_n;
  cfg_t cfg;
  logic run_start;
  logic busy_force;
  logic stats_clear;
  logic drained;
  logic leak_check;

  // Trigger FIFO
  logic trig_valid;
  logic [TrigW-1:0] trig_data;
  logic trig_ready;
  logic [$clog2(TrigFifoDepth + 1)-1:0] trig_count;
  logic trig_full;
  logic trig_empty;

  // Ports and the header arbiter
  port_mask_t hdr_valid;
  hdr_req_t [NumPorts-1:0] hdr;
  port_mask_t hdr_grant;
  logic hdr_grant_valid;
  port_t hdr_grant_index;
  logic table_hdr_ready;
  logic rsp_valid;
  hdr_rsp_t rsp;
  port_mask_t cell_valid;
  cell_data_t [NumPorts-1:0] cell_data;
  port_mask_t cell_ready;
  port_mask_t cell_addr_valid;
  cell_addr_t [NumPorts-1:0] cell_addr;
  port_mask_t link_valid;
  link_write_t [NumPorts-1:0] link;
  port_mask_t link_ready;
  port_mask_t desc_valid;
  handle_t [NumPorts-1:0] desc_handle;
  desc_t [NumPorts-1:0] desc;
  port_mask_t desc_ready;
  evb_ingress_pkg::desc_pending_t [NumPorts-1:0] desc_pending;
  port_mask_t close_valid;
  frag_close_t [NumPorts-1:0] close;
  port_mask_t in_fragment;
  ingress_stat_t [NumPorts-1:0] ingress_stat;

  // Allocation and buffer
  bank_mask_t alloc_avail;
  row_t [NumBanks-1:0] alloc_row;
  bank_count_t [NumBanks-1:0] alloc_bank_free;
  bank_mask_t alloc_take;
  logic [NumFreeSlots-1:0] free_valid;
  cell_free_t [NumFreeSlots-1:0] free;
  cell_addr_t [NumFreeSlots-1:0] free_cell;
  logic leak;
  cell_count_t leak_cells;
  cell_count_t free_cells;
  cell_count_t allocated_cells;
  logic alloc_idle;
  logic [2:0] double_free;
  logic [NumReadSlots-1:0] buffer_free_valid;
  cell_free_t [NumReadSlots-1:0] buffer_free;
  ecc_stat_t buffer_ecc;

  // Links, descriptors and the walker
  logic [NumReadSlots-1:0] link_rd_valid;
  cell_addr_t [NumReadSlots-1:0] link_rd_cell;
  link_read_t [NumReadSlots-1:0] link_rd;
  bank_mask_t link_block;
  logic walk_valid;
  walk_job_t walk;
  logic walk_ready;
  logic walk_done_valid;
  walk_done_t walk_done;
  logic release_walk_valid;
  walk_job_t release_walk;
  logic release_walk_ready;
  logic [NumWalkerFrees-1:0] walker_free_valid;
  cell_free_t [NumWalkerFrees-1:0] walker_free;
  logic walker_idle;
  ecc_stat_t link_ecc;

  // Event table, admission and close commit
  wake_count_t accept_count;
  logic accepts_idle;
  wake_count_t release_count;
  logic [NumClasses-1:0] admit_ok;
  logic [NumClasses-1:0] admit_wait;
  logic hold_valid;
  class_t hold_cls;
  logic share_return_valid;
  class_t share_return_cls;
  frag_cells_t share_return_cells;
  logic [NumCommitSlots-1:0] unseen_return_valid;
  class_t [NumCommitSlots-1:0] unseen_return_cls;
  cell_count_t [NumCommitSlots-1:0] unseen_return_cells;
  logic table_release;
  logic open_valid;
  open_rec_t open;
  side_count_t [NumClasses-1:0] out_of_order_freed;
  logic [NumHandles-1:0] complete;
  logic [NumCommitSlots-1:0] commit_valid;
  commit_t [NumCommitSlots-1:0] commit;
  logic [NumCommitSlots-1:0] closed_valid;
  close_rec_t [NumCommitSlots-1:0] closed;
  logic [NumErrorSlots-1:0] err_valid;
  error_rec_t [NumErrorSlots-1:0] err;
  handle_count_t free_handles;
  cam_count_t cam_used;
  table_stat_t table_stat;
  cell_count_t [NumClasses-1:0] reservable;

  // Monitoring charges and keep credits
  cell_count_t mon_room;
  logic [NumCommitSlots-1:0] mon_charge_valid;
  cell_count_t [NumCommitSlots-1:0] mon_charge_cells;
  logic mon_return_valid;
  cell_count_t mon_return_cells;
  cell_count_t hold_leak_cells;
  cell_count_t mon_charged;
  mon_stat_t mon_stat;
  logic [NumDests-1:0] credit_valid;
  class_credit_t [NumDests-1:0] credit;

  // Scheduler and egresses
  logic sched_release_valid;
  handle_t sched_release_handle;
  logic sched_idle;
  logic [NumDests-1:0] event_valid;
  event_rec_t [NumDests-1:0] event_rec;
  logic [NumDests-1:0] event_ready;
  logic [NumDests-1:0] done_valid;
  egress_done_t [NumDests-1:0] done;
  logic [NumDests-1:0] desc_rd_valid;
  port_t [NumDests-1:0] desc_rd_port;
  handle_t [NumDests-1:0] desc_rd_handle;
  logic [NumDests-1:0] desc_rd_ready;
  logic [NumDests-1:0] desc_return_valid;
  desc_t [NumDests-1:0] desc_return;
  logic [NumDests-1:0][NumReadSlots-1:0] rd_valid;
  cell_read_t [NumDests-1:0][NumReadSlots-1:0] rd;
  logic [NumDests-1:0][NumReadSlots-1:0] rd_ready;
  logic [NumDests-1:0][NumReadSlots-1:0] rd_link_valid;
  cell_link_t [NumDests-1:0][NumReadSlots-1:0] rd_link;
  logic [NumDests-1:0][NumReadSlots-1:0] rd_return_valid;
  cell_return_t [NumDests-1:0][NumReadSlots-1:0] rd_return;
  logic [NumDests-1:0] egress_idle;
  egress_stat_t [NumDests-1:0] egress_stat;

  // Spy
  spy_ctrl_t spy_ctrl;
  cell_count_t spy_room;
  logic spy_charge_valid;
  cell_count_t spy_charge_cells;
  logic spy_return_valid;
  cell_count_t spy_return_cells;
  cell_count_t spy_charged;
  logic spy_freeze_valid;
  event_rec_t spy_freeze;
  logic spy_miss;
  logic spy_armed;
  logic spy_frozen;
  event_rec_t spy_record;
  spy_flags_t spy_flags;
  logic spy_req_valid;
  spy_req_t spy_req;
  logic spy_rsp_valid;
  spy_rsp_t spy_rsp;
  logic spy_desc_rd_valid;
  port_t spy_desc_rd_port;
  handle_t spy_desc_rd_handle;
  logic spy_desc_rd_ready;
  logic spy_desc_return_valid;
  desc_t spy_desc_return;
  logic spy_rd_valid;
  cell_read_t spy_rd;
  logic spy_rd_ready;
  logic spy_link_valid;
  cell_link_t spy_link;
  logic spy_return_valid_cell;
  cell_return_t spy_return_cell;

  // BUSY and status
  logic busy;
  logic error_queue_full;
  stat_t [NumBusyCauses-1:0] busy_time;

  // Synchronize the release of the reset
  evb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // The trigger FIFO and each fragment port take a synchronized reset of
  // their own, because their ready outputs are gated with it and the core
  // reset is too heavily loaded for a port path. A copy can release one cycle
  // apart from the core when rst_ni rises inside the capture window. That is
  // safe, since a word taken one cycle early reaches the core no sooner than
  // the cycle after it, and a port released late only opens a cycle late.
  evb_reset_sync u_trig_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(trig_rst_n)
  );

  // Trigger FIFO
  evb_fifo #(
      .Width(TrigW),
      .Depth(TrigFifoDepth)
  ) u_trig_fifo (
      .clk_i       (clk_i),
      .rst_ni      (trig_rst_n),
      .push_valid_i(trig_tvalid_i),
      .push_ready_o(trig_tready_o),
      .push_data_i (trig_tdata_i),
      .pop_valid_o (trig_valid),
      .pop_ready_i (trig_ready),
      .pop_data_o  (trig_data),
      .count_o     (trig_count),
      .full_o      (trig_full),
      .empty_o     (trig_empty)
  );

  // Fragment ports
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    evb_reset_sync u_port_reset_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(port_rst_n[p])
    );

    evb_ingress #(
        .PortIndex(p)
    ) u_ingress (
        .clk_i            (clk_i),
        .rst_ni           (port_rst_n[p]),
        .cfg_i            (cfg),
        .run_start_i      (run_start),
        .s_tdata_i        (frag_tdata_i[p]),
        .s_tvalid_i       (frag_tvalid_i[p]),
        .s_tlast_i        (frag_tlast_i[p]),
        .s_tready_o       (frag_tready_o[p]),
        .hdr_valid_o      (hdr_valid[p]),
        .hdr_o            (hdr[p]),
        .hdr_ready_i      (hdr_grant[p] && table_hdr_ready),
        .rsp_valid_i      (rsp_valid && (rsp.port == port_t'(p))),
        .rsp_i            (rsp),
        .release_count_i  (release_count),
        .accept_count_i   (accept_count),
        .cell_valid_o     (cell_valid[p]),
        .cell_data_o      (cell_data[p]),
        .cell_ready_i     (cell_ready[p]),
        .cell_addr_valid_i(cell_addr_valid[p]),
        .cell_addr_i      (cell_addr[p]),
        .link_valid_o     (link_valid[p]),
        .link_o           (link[p]),
        .link_ready_i     (link_ready[p]),
        .desc_valid_o     (desc_valid[p]),
        .desc_handle_o    (desc_handle[p]),
        .desc_o           (desc[p]),
        .desc_ready_i     (desc_ready[p]),
        .desc_pending_o   (desc_pending[p]),
        .close_valid_o    (close_valid[p]),
        .close_o          (close[p]),
        .in_fragment_o    (in_fragment[p]),
        .stat_o           (ingress_stat[p])
    );
  end

  // Pick one header per cycle for the ID lane
  evb_rr_arb #(
      .Num(NumPorts)
  ) u_hdr_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_i      (hdr_valid),
      .advance_i  (table_hdr_ready),
      .gnt_o      (hdr_grant),
      .gnt_valid_o(hdr_grant_valid),
      .gnt_index_o(hdr_grant_index)
  );

  // Cell allocation
  always_comb begin
    for (int unsigned slot = 0; slot < NumReadSlots; slot++) begin
      free_valid[slot] = buffer_free_valid[slot];
      free[slot] = buffer_free[slot];
    end
    for (int unsigned slot = 0; slot < NumWalkerFrees; slot++) begin
      free_valid[NumReadSlots+slot] = walker_free_valid[slot];
      free[NumReadSlots+slot] = walker_free[slot];
    end
    for (int unsigned slot = 0; slot < NumFreeSlots; slot++) begin
      free_cell[slot] = free[slot].addr;
    end
  end

  evb_cell_alloc u_cell_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .avail_o          (alloc_avail),
      .row_o            (alloc_row),
      .bank_free_o      (alloc_bank_free),
      .take_i           (alloc_take),
      .free_valid_i     (free_valid),
      .free_cell_i      (free_cell),
      .leak_check_i     (leak_check),
      .leak_o           (leak),
      .leak_cells_o     (leak_cells),
      .free_cells_o     (free_cells),
      .allocated_cells_o(allocated_cells),
      .idle_o           (alloc_idle),
      .double_free_o    (double_free)
  );

  // Cell buffer
  evb_buffer u_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .wr_valid_i        (cell_valid),
      .wr_data_i         (cell_data),
      .wr_ready_o        (cell_ready),
      .wr_addr_valid_o   (cell_addr_valid),
      .wr_addr_o         (cell_addr),
      .alloc_avail_i     (alloc_avail),
      .alloc_row_i       (alloc_row),
      .alloc_bank_free_i (alloc_bank_free),
      .alloc_take_o      (alloc_take),
      .rd_valid_i        (rd_valid),
      .rd_i              (rd),
      .rd_ready_o        (rd_ready),
      .rd_link_valid_o   (rd_link_valid),
      .rd_link_o         (rd_link),
      .rd_return_valid_o (rd_return_valid),
      .rd_return_o       (rd_return),
      .spy_rd_valid_i    (spy_rd_valid),
      .spy_rd_i          (spy_rd),
      .spy_rd_ready_o    (spy_rd_ready),
      .spy_link_valid_o  (spy_link_valid),
      .spy_link_o        (spy_link),
      .spy_return_valid_o(spy_return_valid_cell),
      .spy_return_o      (spy_return_cell),
      .link_rd_valid_o   (link_rd_valid),
      .link_rd_cell_o    (link_rd_cell),
      .link_rd_i         (link_rd),
      .link_block_i      (link_block),
      .free_valid_o      (buffer_free_valid),
      .free_o            (buffer_free),
      .ecc_stat_o        (buffer_ecc)
  );

  // Descriptors, links and the discard walker
  evb_frag_store u_frag_store (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .desc_wr_valid_i        (desc_valid),
      .desc_wr_handle_i       (desc_handle),
      .desc_wr_i              (desc),
      .desc_wr_ready_o        (desc_ready),
      .desc_pending_i         (desc_pending),
      .desc_rd_valid_i        (desc_rd_valid),
      .desc_rd_port_i         (desc_rd_port),
      .desc_rd_handle_i       (desc_rd_handle),
      .desc_rd_ready_o        (desc_rd_ready),
      .desc_return_valid_o    (desc_return_valid),
      .desc_return_o          (desc_return),
      .spy_desc_rd_valid_i    (spy_desc_rd_valid),
      .spy_desc_rd_port_i     (spy_desc_rd_port),
      .spy_desc_rd_handle_i   (spy_desc_rd_handle),
      .spy_desc_rd_ready_o    (spy_desc_rd_ready),
      .spy_desc_return_valid_o(spy_desc_return_valid),
      .spy_desc_return_o      (spy_desc_return),
      .link_wr_valid_i        (link_valid),
      .link_wr_i              (link),
      .link_wr_ready_o        (link_ready),
      .link_rd_valid_i        (link_rd_valid),
      .link_rd_cell_i         (link_rd_cell),
      .link_rd_o              (link_rd),
      .link_block_o           (link_block),
      .walk_valid_i           (walk_valid),
      .walk_i                 (walk),
      .walk_ready_o           (walk_ready),
      .release_walk_valid_i   (release_walk_valid),
      .release_walk_i         (release_walk),
      .release_walk_ready_o   (release_walk_ready),
      .walk_done_valid_o      (walk_done_valid),
      .walk_done_o            (walk_done),
      .free_valid_o           (walker_free_valid),
      .free_o                 (walker_free),
      .idle_o                 (walker_idle),
      .ecc_stat_o             (link_ecc)
  );

  // Event table
  evb_event_table u_event_table (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .run_start_i           (run_start),
      .hdr_valid_i           (hdr_grant_valid),
      .hdr_i                 (hdr[hdr_grant_index]),
      .hdr_ready_o           (table_hdr_ready),
      .rsp_valid_o           (rsp_valid),
      .rsp_o                 (rsp),
      .trig_valid_i          (trig_valid),
      .trig_i                (trig_word_t'(trig_data)),
      .trig_ready_o          (trig_ready),
      .accept_count_o        (accept_count),
      .accepts_idle_o        (accepts_idle),
      .admit_ok_i            (admit_ok),
      .admit_wait_i          (admit_wait),
      .hold_valid_o          (hold_valid),
      .hold_cls_o            (hold_cls),
      .share_return_valid_o  (share_return_valid),
      .share_return_cls_o    (share_return_cls),
      .share_return_cells_o  (share_return_cells),
      .unseen_return_valid_o (unseen_return_valid),
      .unseen_return_cls_o   (unseen_return_cls),
      .unseen_return_cells_o (unseen_return_cells),
      .release_o             (table_release),
      .release_count_i       (release_count),
      .out_of_order_freed_i  (out_of_order_freed),
      .close_valid_i         (close_valid),
      .close_i               (close),
      .desc_pending_i        (desc_pending),
      .open_valid_o          (open_valid),
      .open_o                (open),
      .complete_o            (complete),
      .commit_valid_i        (commit_valid),
      .commit_i              (commit),
      .closed_valid_o        (closed_valid),
      .closed_o              (closed),
      .sched_release_valid_i (sched_release_valid),
      .sched_release_handle_i(sched_release_handle),
      .walk_valid_o          (walk_valid),
      .walk_o                (walk),
      .walk_ready_i          (walk_ready),
      .walk_done_valid_i     (walk_done_valid && !walk_done.held),
      .walk_done_handle_i    (walk_done.handle),
      .err_valid_o           (err_valid),
      .err_o                 (err),
      .free_handles_o        (free_handles),
      .cam_used_o            (cam_used),
      .stat_o                (table_stat)
  );

  // Close commit
  evb_timeout u_timeout (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .open_valid_i  (open_valid),
      .open_i        (open),
      .complete_i    (complete),
      .commit_valid_o(commit_valid),
      .commit_o      (commit)
  );

  // Admission; a leak found at drain empties the ledgers with the free lists
  evb_admit u_admit (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .reinit_i             (leak),
      .admit_ok_o           (admit_ok),
      .admit_wait_o         (admit_wait),
      .hold_valid_i         (hold_valid),
      .hold_cls_i           (hold_cls),
      .share_return_valid_i (share_return_valid),
      .share_return_cls_i   (share_return_cls),
      .share_return_cells_i (share_return_cells),
      .unseen_return_valid_i(unseen_return_valid),
      .unseen_return_cls_i  (unseen_return_cls),
      .unseen_return_cells_i(unseen_return_cells),
      .table_release_i      (table_release),
      .close_valid_i        (close_valid),
      .close_i              (close),
      .free_valid_i         (free_valid),
      .free_i               (free),
      .mon_room_o           (mon_room),
      .mon_charge_valid_i   (mon_charge_valid),
      .mon_charge_cells_i   (mon_charge_cells),
      .mon_return_valid_i   (mon_return_valid),
      .mon_return_cells_i   (mon_return_cells),
      .mon_charged_o        (mon_charged),
      .spy_room_o           (spy_room),
      .spy_charge_valid_i   (spy_charge_valid),
      .spy_charge_cells_i   (spy_charge_cells),
      .spy_return_valid_i   (spy_return_valid),
      .spy_return_cells_i   (spy_return_cells),
      .spy_charged_o        (spy_charged),
      .hold_leak_cells_i    (hold_leak_cells),
      .credit_valid_i       (credit_valid),
      .credit_i             (credit),
      .allocated_cells_i    (allocated_cells),
      .release_count_o      (release_count),
      .reservable_o         (reservable)
  );

  // BUSY
  evb_busy u_busy (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .reservable_i      (reservable),
      .free_handles_i    (free_handles),
      .cam_used_i        (cam_used),
      .trig_fifo_full_i  (trig_full),
      .error_queue_full_i(error_queue_full),
      .force_i           (busy_force),
      .busy_o            (busy),
      .cause_o           (busy_cause_o),
      .stats_clear_i     (stats_clear),
      .busy_time_o       (busy_time)
  );

  // Scheduler
  evb_sched u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .run_start_i         (run_start),
      .open_valid_i        (open_valid),
      .open_i              (open),
      .closed_valid_i      (closed_valid),
      .closed_i            (closed),
      .event_valid_o       (event_valid),
      .event_o             (event_rec),
      .event_ready_i       (event_ready),
      .done_valid_i        (done_valid),
      .done_i              (done),
      .release_valid_o     (sched_release_valid),
      .release_handle_o    (sched_release_handle),
      .out_of_order_freed_o(out_of_order_freed),
      .mon_room_i          (mon_room),
      .mon_charge_valid_o  (mon_charge_valid),
      .mon_charge_cells_o  (mon_charge_cells),
      .mon_return_valid_o  (mon_return_valid),
      .mon_return_cells_o  (mon_return_cells),
      .mon_stat_o          (mon_stat),
      .spy_ctrl_i          (spy_ctrl),
      .spy_room_i          (spy_room),
      .spy_charge_valid_o  (spy_charge_valid),
      .spy_charge_cells_o  (spy_charge_cells),
      .spy_return_valid_o  (spy_return_valid),
      .spy_return_cells_o  (spy_return_cells),
      .spy_freeze_valid_o  (spy_freeze_valid),
      .spy_freeze_o        (spy_freeze),
      .spy_miss_o          (spy_miss),
      .spy_armed_o         (spy_armed),
      .spy_frozen_o        (spy_frozen),
      .hold_leak_cells_o   (hold_leak_cells),
      .release_walk_valid_o(release_walk_valid),
      .release_walk_o      (release_walk),
      .release_walk_ready_i(release_walk_ready),
      .walk_done_valid_i   (walk_done_valid && walk_done.held),
      .walk_done_i         (walk_done),
      .idle_o              (sched_idle)
  );

  // Event outputs
  for (genvar d = 0; d < NumDests; d++) begin : gen_dest
    evb_egress #(
        .DestIndex(d)
    ) u_egress (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .event_valid_i      (event_valid[d]),
        .event_i            (event_rec[d]),
        .event_ready_o      (event_ready[d]),
        .desc_rd_valid_o    (desc_rd_valid[d]),
        .desc_rd_port_o     (desc_rd_port[d]),
        .desc_rd_handle_o   (desc_rd_handle[d]),
        .desc_rd_ready_i    (desc_rd_ready[d]),
        .desc_return_valid_i(desc_return_valid[d]),
        .desc_return_i      (desc_return[d]),
        .rd_valid_o         (rd_valid[d]),
        .rd_o               (rd[d]),
        .rd_ready_i         (rd_ready[d]),
        .rd_link_valid_i    (rd_link_valid[d]),
        .rd_link_i          (rd_link[d]),
        .rd_return_valid_i  (rd_return_valid[d]),
        .rd_return_i        (rd_return[d]),
        .m_tdata_o          (evt_tdata_o[d]),
        .m_tkeep_o          (evt_tkeep_o[d]),
        .m_tlast_o          (evt_tlast_o[d]),
        .m_tvalid_o         (evt_tvalid_o[d]),
        .m_tready_i         (evt_tready_i[d]),
        .credit_valid_o     (credit_valid[d]),
        .credit_o           (credit[d]),
        .done_valid_o       (done_valid[d]),
        .done_o             (done[d]),
        .idle_o             (egress_idle[d]),
        .stat_o             (egress_stat[d])
    );
  end

  // A transfer taken this cycle counts against drained at once, so a load of
  // the active configuration never lands in the middle of a fragment
  // that was accepted in the same cycle. An accept stays counted in the
  // event table's queue until its open, and from then on in the free handles.
  evb_csr u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .cfg_o             (cfg),
      .run_start_o       (run_start),
      .busy_force_o      (busy_force),
      .stats_clear_o     (stats_clear),
      .free_handles_i    (free_handles),
      .in_fragment_i     (in_fragment | (frag_tvalid_i & frag_tready_o)),
      .trig_fifo_empty_i (trig_empty && accepts_idle && !(trig_tvalid_i && trig_tready_o)),
      .egress_idle_i     (egress_idle),
      .walker_idle_i     (walker_idle),
      .alloc_idle_i      (alloc_idle),
      .sched_idle_i      (sched_idle),
      .drained_o         (drained),
      .leak_check_o      (leak_check),
      .leak_i            (leak),
      .leak_cells_i      (leak_cells),
      .free_cells_i      (free_cells),
      .cam_used_i        (cam_used),
      .mon_charged_i     (mon_charged),
      .spy_charged_i     (spy_charged),
      .busy_i            (busy_o),
      .busy_cause_i      (busy_cause_o),
      .busy_time_i       (busy_time),
      .ingress_stat_i    (ingress_stat),
      .table_stat_i      (table_stat),
      .buffer_ecc_i      (buffer_ecc),
      .link_ecc_i        (link_ecc),
      .double_free_i     (double_free),
      .egress_stat_i     (egress_stat),
      .mon_stat_i        (mon_stat),
      .err_valid_i       (err_valid),
      .err_i             (err),
      .error_queue_full_o(error_queue_full),
      .spy_ctrl_o        (spy_ctrl),
      .spy_armed_i       (spy_armed),
      .spy_frozen_i      (spy_frozen),
      .spy_freeze_i      (spy_freeze_valid),
      .spy_miss_i        (spy_miss),
      .spy_record_i      (spy_record),
      .spy_flags_i       (spy_flags),
      .spy_req_valid_o   (spy_req_valid),
      .spy_req_o         (spy_req),
      .spy_rsp_valid_i   (spy_rsp_valid),
      .spy_rsp_i         (spy_rsp)
  );

  // Spy reader
  evb_spy u_spy (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .freeze_valid_i     (spy_freeze_valid),
      .freeze_i           (spy_freeze),
      .frozen_i           (spy_frozen),
      .req_valid_i        (spy_req_valid),
      .req_i              (spy_req),
      .rsp_valid_o        (spy_rsp_valid),
      .rsp_o              (spy_rsp),
      .record_o           (spy_record),
      .flags_o            (spy_flags),
      .desc_rd_valid_o    (spy_desc_rd_valid),
      .desc_rd_port_o     (spy_desc_rd_port),
      .desc_rd_handle_o   (spy_desc_rd_handle),
      .desc_rd_ready_i    (spy_desc_rd_ready),
      .desc_return_valid_i(spy_desc_return_valid),
      .desc_return_i      (spy_desc_return),
      .rd_valid_o         (spy_rd_valid),
      .rd_o               (spy_rd),
      .rd_ready_i         (spy_rd_ready),
      .rd_link_valid_i    (spy_link_valid),
      .rd_link_i          (spy_link),
      .rd_return_valid_i  (spy_return_valid_cell),
      .rd_return_i        (spy_return_cell)
  );

  // BUSY comes straight from its register, which the reset sets
  assign busy_o = busy;

  // Check the reset rule at the falling edge, where no register changes
`ifndef SYNTHESIS
  // Check nothing until a reset has reached the registers. Before the first
  // reset every synchronizer and the state behind it hold power-up values,
  // which the rule does not cover. The flag is verification state and starts
  // from its declared value, which lint reports.
  /* verilator lint_off PROCASSINIT */
  bit reset_applied = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_applied <= 1'b1;
    end
  end

  logic clk_n;
  logic core_closed;
  logic ports_closed;
  assign clk_n = !clk_i;
  assign core_closed = (evt_tvalid_o == '0) && !pready_o && !irq_o && busy_o;
  assign ports_closed = (frag_tready_o == '0) && !trig_tready_o && core_closed;

  `EVB_ASSERT(ClosedWhileResetLow, !rst_ni |-> ports_closed, clk_n, reset_applied)
  `EVB_ASSERT(CoreClosedInReset, !rst_n |-> core_closed, clk_n, reset_applied)
  `EVB_ASSERT(TriggerClosedInReset, !trig_rst_n |-> !trig_tready_o, clk_n, reset_applied)
  `EVB_ASSERT(SynchronizersHeld, !rst_ni |-> !rst_n && !trig_rst_n && (port_rst_n == '0), clk_n,
              reset_applied)

  // Check the first cycle after each release and the skew between the copies
  `EVB_ASSERT(TriggerOpenAfterRelease, $rose(trig_rst_n) |-> trig_tready_o, clk_n, reset_applied)
  `EVB_ASSERT(TriggerCopySkew, (trig_rst_n != rst_n) |=> (trig_rst_n == rst_n), clk_n,
              reset_applied)
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `EVB_ASSERT(PortClosedInReset, !port_rst_n[p] |-> !frag_tready_o[p], clk_n, reset_applied)
    `EVB_ASSERT(PortOpenAfterRelease, $rose(port_rst_n[p]) |-> frag_tready_o[p], clk_n,
                reset_applied)
    `EVB_ASSERT(PortCopySkew, (port_rst_n[p] != rst_n) |=> (port_rst_n[p] == rst_n), clk_n,
                reset_applied)
  end
`endif

  // Track the header each port has in the ID lane
`ifndef SYNTHESIS
  port_mask_t hdr_taken;
  port_mask_t hdr_answered;
  port_mask_t hdr_pending_q;
  assign hdr_taken = table_hdr_ready ? hdr_grant : '0;
  assign hdr_answered = rsp_valid ? (port_mask_t'(1) << rsp.port) : '0;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hdr_pending_q <= '0;
    end else begin
      hdr_pending_q <= (hdr_pending_q & ~hdr_answered) | hdr_taken;
    end
  end
`endif

  `EVB_ASSERT(ResponseToPendingPort, (hdr_answered & ~hdr_pending_q) == '0, clk_i, rst_n)
  `EVB_ASSERT(OneHeaderPerPort, (hdr_taken & hdr_pending_q) == '0, clk_i, rst_n)

  // Check the trigger FIFO, the header grant and the frees
  `EVB_ASSERT(TriggerReadyLowWhenFull, trig_full |-> !trig_tready_o, clk_i, rst_n)
  `EVB_ASSERT(TriggerCountInRange, 32'(trig_count) <= TrigFifoDepth, clk_i, rst_n)
  `EVB_ASSERT(OneHeaderGrant, $onehot0(hdr_grant), clk_i, rst_n)
  `EVB_ASSERT(ReadFreesDistinct, !(free_valid[0] && free_valid[1] && free[0].addr == free[1].addr),
              clk_i, rst_n)
  `EVB_ASSERT(RunStartOnlyDrained, run_start |-> $past(drained), clk_i, rst_n)
  `EVB_ASSERT_KNOWN(OutputsKnown, {frag_tready_o, trig_tready_o, evt_tvalid_o, busy_o, pready_o,
                                   irq_o}, clk_i, rst_n)

endmodule
