// Event scheduler

`include "evb_assert.svh"

module evb_sched
  import evb_pkg::*;
#(
    // Stages between an ID-ordered close and its queue flags, which make the earliest offer
    // 16 cycles after the close
    parameter int unsigned FlagDelay = 11
) (
    input logic clk_i,
    input logic rst_ni,
    // The scheduler reads the mode, destinations, class and monitoring settings
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic run_start_i,

    // Opens and closes
    input logic                            open_valid_i,
    input open_rec_t                       open_i,
    input logic       [NumCommitSlots-1:0] closed_valid_i,
    input close_rec_t [NumCommitSlots-1:0] closed_i,

    // Dispatch to the egresses
    output logic         [NumDests-1:0] event_valid_o,
    output event_rec_t   [NumDests-1:0] event_o,
    input  logic         [NumDests-1:0] event_ready_i,
    input  logic         [NumDests-1:0] done_valid_i,
    input  egress_done_t [NumDests-1:0] done_i,

    // Handle release
    output logic    release_valid_o,
    output handle_t release_handle_o,

    // Out-of-order places freed this cycle, per class
    output side_count_t [NumClasses-1:0] out_of_order_freed_o,

    // Monitoring charges and their returns
    input  cell_count_t                      mon_room_i,
    output logic        [NumCommitSlots-1:0] mon_charge_valid_o,
    output cell_count_t [NumCommitSlots-1:0] mon_charge_cells_o,
    output logic                             mon_return_valid_o,
    output cell_count_t                      mon_return_cells_o,
    output mon_stat_t                        mon_stat_o,

    // Spy arming, match, charge and release
    input  spy_ctrl_t   spy_ctrl_i,
    input  cell_count_t spy_room_i,
    output logic        spy_charge_valid_o,
    output cell_count_t spy_charge_cells_o,
    output logic        spy_return_valid_o,
    output cell_count_t spy_return_cells_o,
    output logic        spy_freeze_valid_o,
    output event_rec_t  spy_freeze_o,
    output logic        spy_miss_o,
    output logic        spy_armed_o,
    output logic        spy_frozen_o,

    // Cells a release walk could not reach, with its returns
    output cell_count_t hold_leak_cells_o,

    // Release walks of held events
    output logic       release_walk_valid_o,
    output walk_job_t  release_walk_o,
    input  logic       release_walk_ready_i,
    input  logic       walk_done_valid_i,
    input  walk_done_t walk_done_i,

    // Status
    output logic idle_o
);

  localparam int unsigned NumQueues = NumDests * NumClasses;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned NumAppends = 1 + NumCommitSlots;

  typedef logic [QueueW-1:0] queue_t;

  // Open path
  logic chosen_valid;
  open_rec_t chosen_open;
  dest_t chosen_dest;
  handle_count_t [NumDests-1:0] load;
  logic [NumClasses-1:0] id_ordered;
  logic [NumClasses-1:0] monitored_q;

  // Close path
  handle_t [NumCommitSlots-1:0] closed_handle;
  logic [NumCommitSlots-1:0] close_valid;
  close_rec_t [NumCommitSlots-1:0] close_rec;
  class_t [NumCommitSlots-1:0] closed_cls;
  dest_t [NumCommitSlots-1:0] closed_dest;
  class_t [NumCommitSlots-1:0] close_cls;
  dest_t [NumCommitSlots-1:0] close_dest;
  logic [NumDests-1:0] dest_backlog;
  logic bypass;
  handle_t bypass_handle;
  dest_t bypass_dest;
  class_t bypass_cls;
  port_mask_t bypass_received;
  port_mask_t bypass_expected;
  event_status_t bypass_status;
  logic [NumCommitSlots-1:0] action_valid;
  logic [NumCommitSlots-1:0] discard_valid;
  handle_t [NumCommitSlots-1:0] discard_handle;

  // Queues
  logic [NumAppends-1:0] append_valid;
  queue_t [NumAppends-1:0] append_queue;
  handle_t [NumAppends-1:0] append_handle;
  logic [NumAppends-1:0] append_closed;
  logic [NumCommitSlots-1:0] flag_valid;
  handle_t [NumCommitSlots-1:0] flag_handle;
  logic [NumCommitSlots-1:0] flag_discard;
  logic flags_pending;
  logic fill_valid;
  logic freed_valid;
  class_t freed_cls;
  side_count_t [NumClasses-1:0] freed_q;
  handle_t [NumQueues-1:0] head;
  logic [NumQueues-1:0] head_ready;
  logic [NumQueues-1:0] head_skip;
  logic [NumQueues-1:0] occupied;
  handle_count_t [NumQueues-1:0] count;
  logic queues_busy;

  // Selection and dispatch
  logic [NumDests-1:0] dest_idle;
  logic [NumDests-1:0] dest_free;
  logic [NumDests-1:0] pick_valid;
  class_t [NumDests-1:0] pick_cls;
  logic [NumDests-1:0] drr_grant;
  logic [NumQueues-1:0] select_request;
  logic [NumQueues-1:0] select_grant;
  logic select_valid;
  queue_t select_queue;
  dest_t select_dest;
  class_t select_cls;
  handle_t select_handle;
  logic select_skip;
  logic select_take;
  logic [NumQueues-1:0] select_pop;
  logic [NumQueues-1:0] select_dispatch;
  logic dispatch;
  logic read_valid;
  handle_t read_handle;
  handle_t wait_handle;
  logic [NumDests-1:0] charge_valid;
  logic [NumDests-1:0][NumClasses-1:0] owed;
  event_id_t read_event_id;
  bcid_t read_bcid;
  port_mask_t read_received;
  port_mask_t read_expected;
  event_status_t read_status;

  // Monitoring
  logic [NumCommitSlots-1:0] chosen;
  logic [NumCommitSlots-1:0] copy_valid;
  handle_t [NumCommitSlots-1:0] copy_handle;
  class_t [NumCommitSlots-1:0] copy_cls;
  logic [NumCommitSlots-1:0] monitored_valid;
  handle_t [NumCommitSlots-1:0] monitored_handle;
  logic mon_head_valid;
  handle_t mon_head_handle;
  class_t mon_head_cls;
  dest_t mon_head_dest;
  logic monitor_busy;
  logic [NumDests-1:0] pick_mon;
  logic [NumDests-1:0] mon_owed;
  logic [NumDests-1:0] done_copy;
  egress_done_t [NumDests-1:0] done_tracked;
  logic mon_request;
  logic mon_turn_q;
  logic mon_take;
  logic wait_valid;
  logic wait_copy;
  logic wait_keep;
  logic wait_monitored;
  logic record_valid;
  event_rec_t record;
  logic [NumDests-1:0] done_release;
  logic walk_release_valid;
  handle_t walk_release_handle;
  logic hold_busy;
  logic [CellCountW:0] pending_cells;
  logic [CellCountW:0] pending_cells_next;

  // Spy
  logic read_primary;
  handle_t read_primary_handle;
  class_t read_primary_cls;
  dest_t read_primary_dest;
  logic spy_keep;
  logic spy_freeze;

  // Releases
  logic release_pick_valid;
  handle_t release_pick;
  logic release_pending;
  logic release_valid_q;
  handle_t release_handle_q;
  logic idle_q;

  // Take the output order of each class
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      id_ordered[c] = cfg_i.cls[c].id_ordered;
    end
  end

  // Note the monitored classes, which never take the bypass
  // The configuration changes only while the block is drained, so the flags are current long
  // before the next close reads them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      monitored_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        monitored_q[c] <= cfg_i.cls[c].mon_prescale != '0;
      end
    end
  end

  // Choose the destination of each opened event
  evb_dest_select u_dest_select (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (cfg_i),
      .valid_i(open_valid_i),
      .open_i (open_i),
      .load_i (load),
      .valid_o(chosen_valid),
      .open_o (chosen_open),
      .dest_o (chosen_dest)
  );

  // Keep the records of every handle
  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      closed_handle[s] = closed_i[s].handle;
    end
  end

  evb_sched_records u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_valid_i   (chosen_valid),
      .open_i         (chosen_open),
      .open_dest_i    (chosen_dest),
      .close_valid_i  (close_valid),
      .close_i        (close_rec),
      .arrive_handle_i(closed_handle),
      .arrive_cls_o   (closed_cls),
      .arrive_dest_o  (closed_dest),
      .close_cls_o    (close_cls),
      .close_dest_o   (close_dest),
      .read_valid_i   (read_valid),
      .read_handle_i  (read_handle),
      .slot_handle_i  (wait_handle),
      .read_event_id_o(read_event_id),
      .read_bcid_o    (read_bcid),
      .read_received_o(read_received),
      .read_expected_o(read_expected),
      .read_status_o  (read_status)
  );

  // Choose events for monitoring as they close and judge their copies a cycle later
  evb_sched_monitor u_monitor (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .run_start_i         (run_start_i),
      .closed_valid_i      (closed_valid_i),
      .closed_i            (closed_i),
      .arrive_cls_i        (closed_cls),
      .arrive_dest_i       (closed_dest),
      .chosen_o            (chosen),
      .mon_room_i          (mon_room_i),
      .mon_charge_valid_o  (mon_charge_valid_o),
      .mon_charge_cells_o  (mon_charge_cells_o),
      .mon_stat_o          (mon_stat_o),
      .pending_cells_o     (pending_cells),
      .pending_cells_next_o(pending_cells_next),
      .copy_valid_o        (copy_valid),
      .copy_handle_o       (copy_handle),
      .copy_cls_o          (copy_cls),
      .monitored_valid_o   (monitored_valid),
      .monitored_handle_o  (monitored_handle),
      .head_valid_o        (mon_head_valid),
      .head_handle_o       (mon_head_handle),
      .head_cls_o          (mon_head_cls),
      .head_dest_o         (mon_head_dest),
      .pop_i               (mon_take),
      .busy_o              (monitor_busy)
  );

  // Offer a completion-ordered close straight to an idle destination only while no class of
  // that destination holds a ready head or a completion-ordered backlog, and no copy waits for it
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      dest_backlog[d] = mon_head_valid && (cfg_i.mon_dest == dest_t'(d));
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (head_ready[d*NumClasses+c] ||
            (occupied[d*NumClasses+c] && !cfg_i.cls[c].id_ordered)) begin
          dest_backlog[d] = 1'b1;
        end
      end
    end
  end

  // Register the closes, bypass them or route them to their queues
  evb_sched_commit #(
      .FlagDelay(FlagDelay)
  ) u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .id_ordered_i     (id_ordered),
      .closed_valid_i   (closed_valid_i),
      .closed_i         (closed_i),
      .monitored_i      (monitored_q),
      .arrive_cls_i     (closed_cls),
      .arrive_dest_i    (closed_dest),
      .close_cls_i      (close_cls),
      .close_dest_i     (close_dest),
      .dest_idle_i      (dest_idle),
      .dest_backlog_i   (dest_backlog),
      .close_valid_o    (close_valid),
      .close_o          (close_rec),
      .bypass_o         (bypass),
      .bypass_handle_o  (bypass_handle),
      .bypass_dest_o    (bypass_dest),
      .bypass_cls_o     (bypass_cls),
      .bypass_received_o(bypass_received),
      .bypass_expected_o(bypass_expected),
      .bypass_status_o  (bypass_status),
      .append_valid_o   (append_valid[NumAppends-1:1]),
      .append_queue_o   (append_queue[NumAppends-1:1]),
      .append_handle_o  (append_handle[NumAppends-1:1]),
      .discard_valid_o  (discard_valid),
      .discard_handle_o (discard_handle),
      .flag_valid_o     (flag_valid),
      .flag_handle_o    (flag_handle),
      .flag_discard_o   (flag_discard),
      .action_valid_o   (action_valid),
      .flags_pending_o  (flags_pending)
  );

  // Link ID-ordered events at open and completion-ordered ones at close
  assign append_valid[0] = chosen_valid && id_ordered[chosen_open.cls] && !chosen_open.out_of_order;
  assign append_queue[0] = {chosen_dest, chosen_open.cls};
  assign append_handle[0] = chosen_open.handle;
  assign append_closed = {{NumCommitSlots{1'b1}}, 1'b0};

  // Place an ID-ordered event that opens out of order in the set
  assign fill_valid = chosen_valid && id_ordered[chosen_open.cls] && chosen_open.out_of_order;

  evb_sched_queues #(
      .NumAppends(NumAppends)
  ) u_queues (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .append_valid_i (append_valid),
      .append_queue_i (append_queue),
      .append_handle_i(append_handle),
      .append_closed_i(append_closed),
      .append_id_i    (chosen_open.event_id),
      .fill_valid_i   (fill_valid),
      .fill_queue_i   ({chosen_dest, chosen_open.cls}),
      .fill_handle_i  (chosen_open.handle),
      .fill_id_i      (chosen_open.event_id),
      .close_valid_i  (flag_valid),
      .close_handle_i (flag_handle),
      .close_discard_i(flag_discard),
      .pop_valid_i    (select_take),
      .pop_select_i   (select_pop),
      .pop_queue_i    (select_queue),
      .head_o         (head),
      .ready_o        (head_ready),
      .skip_o         (head_skip),
      .occupied_o     (occupied),
      .count_o        (count),
      .busy_o         (queues_busy),
      .freed_valid_o  (freed_valid),
      .freed_cls_o    (freed_cls)
  );

  // Report each freed set entry to the ID lane by class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        freed_q[c] <= side_count_t'(freed_valid && (freed_cls == class_t'(c)));
      end
    end
  end

  // Share each free destination among its ready classes and, at the monitoring destination,
  // the monitor queue
  for (genvar d = 0; d < NumDests; d++) begin : gen_drr
    logic [NumClasses-1:0][15:0] quantum;
    logic mon_here;

    assign mon_here = cfg_i.mon_dest == dest_t'(d);

    for (genvar c = 0; c < NumClasses; c++) begin : gen_quantum
      assign quantum[c] = cfg_i.cls[c].quantum;
    end

    evb_drr u_drr (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .quantum_i     (quantum),
        .ready_i       (head_ready[d*NumClasses+:NumClasses]),
        .occupied_i    (occupied[d*NumClasses+:NumClasses]),
        .owed_i        (owed[d]),
        .free_i        (dest_free[d]),
        .mon_quantum_i (cfg_i.mon_quantum),
        .mon_ready_i   (mon_here && mon_head_valid),
        .mon_occupied_i(mon_here && mon_head_valid),
        .mon_owed_i    (mon_owed[d]),
        .grant_i       (drr_grant[d]),
        .charge_valid_i(charge_valid[d]),
        .charge_cls_i  (done_i[d].cls),
        .charge_mon_i  (done_copy[d]),
        .charge_bytes_i(done_i[d].bytes),
        .pick_valid_o  (pick_valid[d]),
        .pick_cls_o    (pick_cls[d]),
        .pick_mon_o    (pick_mon[d])
    );
  end

  // Give the record port to the monitor queue's pick and the queue heads in turn. The monitor
  // takes the port only on its turn, which is registered, so that the choice stays off the
  // arbiter's grant path.
  assign mon_request = pick_mon[cfg_i.mon_dest];
  assign mon_take = mon_request && mon_head_valid && mon_turn_q && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_turn_q <= 1'b0;
    end else begin
      mon_turn_q <= mon_request && !mon_take;
    end
  end

  // Take one head per cycle: a destination's pick or a discarded head to skip
  always_comb begin
    select_request = head_skip;
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (pick_valid[d]) begin
        select_request[d*NumClasses+int'(pick_cls[d])] = 1'b1;
      end
    end
  end

  evb_rr_arb #(
      .Num(NumQueues)
  ) u_select_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (select_request),
      .advance_i  (!bypass && !mon_take),
      .gnt_o      (select_grant),
      .gnt_valid_o(select_valid),
      .gnt_index_o(select_queue)
  );

  assign {select_dest, select_cls} = select_queue;
  always_comb begin
    select_handle = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      select_handle = select_handle | (head[q] & {HandleW{select_grant[q]}});
    end
  end

  assign select_skip = (head_skip & select_grant) != '0;
  assign select_take = select_valid && (select_skip || (!bypass && !mon_take));
  assign dispatch = select_valid && !select_skip && !bypass && !mon_take;
  assign read_valid = dispatch || bypass || mon_take;
  always_comb begin
    if (bypass) begin
      read_handle = bypass_handle;
    end else if (mon_take) begin
      read_handle = mon_head_handle;
    end else begin
      read_handle = select_handle;
    end
  end

  // Qualify the grant per queue for the pop and the round robin. The grant is
  // one-hot, so the skip, bypass and copy terms need no reduction over the
  // queues, which keeps them off the pop path. A skip reads no record, so it
  // goes ahead beside a bypass or a copy.
  assign select_pop = select_grant & (head_skip | {NumQueues{!bypass && !mon_take}});
  assign select_dispatch = select_grant & ~head_skip & {NumQueues{!bypass && !mon_take}};

  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      drr_grant[d] = (select_dispatch[d*NumClasses+:NumClasses] != '0) ||
          (mon_take && (cfg_i.mon_dest == dest_t'(d)));
    end
  end

  // Read the record and hand it to the destination
  evb_sched_dispatch u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dispatch_i        (dispatch),
      .select_handle_i   (select_handle),
      .select_dest_i     (select_dest),
      .select_cls_i      (select_cls),
      .bypass_i          (bypass),
      .bypass_handle_i   (bypass_handle),
      .bypass_dest_i     (bypass_dest),
      .bypass_cls_i      (bypass_cls),
      .bypass_received_i (bypass_received),
      .bypass_expected_i (bypass_expected),
      .bypass_status_i   (bypass_status),
      .copy_i            (mon_take),
      .copy_handle_i     (mon_head_handle),
      .copy_dest_i       (cfg_i.mon_dest),
      .copy_cls_i        (mon_head_cls),
      .copy_header_dest_i(mon_head_dest),
      .wait_valid_o      (wait_valid),
      .wait_copy_o       (wait_copy),
      .wait_keep_i       (wait_keep),
      .wait_monitored_i  (wait_monitored),
      .wait_handle_o     (wait_handle),
      .read_event_id_i   (read_event_id),
      .read_bcid_i       (read_bcid),
      .read_received_i   (read_received),
      .read_expected_i   (read_expected),
      .read_status_i     (read_status),
      .read_primary_o    (read_primary),
      .read_handle_o     (read_primary_handle),
      .read_cls_o        (read_primary_cls),
      .read_dest_o       (read_primary_dest),
      .spy_keep_i        (spy_keep),
      .record_valid_o    (record_valid),
      .record_o          (record),
      .count_i           (count),
      .event_valid_o     (event_valid_o),
      .event_o           (event_o),
      .event_ready_i     (event_ready_i),
      .done_valid_i      (done_valid_i),
      .done_i            (done_i),
      .dest_idle_o       (dest_idle),
      .dest_free_o       (dest_free),
      .charge_valid_o    (charge_valid),
      .owed_o            (owed),
      .mon_owed_o        (mon_owed),
      .done_copy_o       (done_copy),
      .load_o            (load)
  );

  // Take the copy bit of a done from the scheduler's own record of the events in flight
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      done_tracked[d]      = done_i[d];
      done_tracked[d].copy = done_copy[d];
    end
  end

  // Match the primaries against the spy's arming as their records are read
  evb_sched_spy u_spy (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .ctrl_i              (spy_ctrl_i),
      .room_i              (spy_room_i),
      .pending_cells_i     (pending_cells),
      .pending_cells_next_i(pending_cells_next),
      .frozen_i            (spy_frozen_o),
      .read_valid_i        (read_primary),
      .read_event_id_i     (read_event_id),
      .read_cls_i          (read_primary_cls),
      .read_dest_i         (read_primary_dest),
      .keep_o              (spy_keep),
      .freeze_o            (spy_freeze),
      .charge_valid_o      (spy_charge_valid_o),
      .charge_cells_o      (spy_charge_cells_o),
      .miss_o              (spy_miss_o),
      .armed_o             (spy_armed_o)
  );

  assign spy_freeze_valid_o = spy_freeze;
  assign spy_freeze_o       = record;

  // Hold copied and frozen events until every reader is done and their cells are walked
  evb_sched_hold u_hold (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .copy_valid_i         (copy_valid),
      .copy_handle_i        (copy_handle),
      .copy_cls_i           (copy_cls),
      .monitored_valid_i    (monitored_valid),
      .monitored_handle_i   (monitored_handle),
      .wait_valid_i         (wait_valid),
      .wait_handle_i        (wait_handle),
      .wait_copy_i          (wait_copy),
      .keep_o               (wait_keep),
      .monitored_o          (wait_monitored),
      .record_valid_i       (record_valid && !record.copy),
      .record_handle_i      (record.handle),
      .record_received_i    (record.received),
      .freeze_valid_i       (spy_freeze),
      .freeze_handle_i      (read_primary_handle),
      .freeze_cls_i         (read_primary_cls),
      .unfreeze_i           (spy_ctrl_i.unfreeze),
      .frozen_o             (spy_frozen_o),
      .done_valid_i         (done_valid_i),
      .done_i               (done_tracked),
      .done_release_o       (done_release),
      .walk_release_valid_o (walk_release_valid),
      .walk_release_handle_o(walk_release_handle),
      .release_walk_valid_o (release_walk_valid_o),
      .release_walk_o       (release_walk_o),
      .release_walk_ready_i (release_walk_ready_i),
      .walk_done_valid_i    (walk_done_valid_i),
      .walk_done_i          (walk_done_i),
      .mon_return_valid_o   (mon_return_valid_o),
      .mon_return_cells_o   (mon_return_cells_o),
      .spy_return_valid_o   (spy_return_valid_o),
      .spy_return_cells_o   (spy_return_cells_o),
      .leak_cells_o         (hold_leak_cells_o),
      .busy_o               (hold_busy)
  );

  // Release handles sent, skipped or discarded at commit
  evb_sched_release u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .discard_valid_i (discard_valid),
      .discard_handle_i(discard_handle),
      .skip_valid_i    (select_valid && select_skip),
      .skip_handle_i   (select_handle),
      .done_valid_i    (done_release),
      .done_i          (done_tracked),
      .walk_valid_i    (walk_release_valid),
      .walk_handle_i   (walk_release_handle),
      .pick_valid_o    (release_pick_valid),
      .pick_handle_o   (release_pick),
      .pending_o       (release_pending)
  );

  // Register the release for the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= 1'b0;
      release_handle_q <= '0;
    end else begin
      release_valid_q <= release_pick_valid;
      if (release_pick_valid) begin
        release_handle_q <= release_pick;
      end
    end
  end

  // Report idle once nothing is queued, in flight or waiting for release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (occupied == '0) && (dest_idle == '1) && !release_pending &&
          !release_valid_q && !queues_busy && (close_valid == '0) && (action_valid == '0) &&
          !flags_pending && (freed_q == '0) &&
          !chosen_valid && !open_valid_i && (closed_valid_i == '0) && !monitor_busy &&
          !hold_busy;
    end
  end

  assign release_valid_o      = release_valid_q;
  assign out_of_order_freed_o = freed_q;
  assign release_handle_o     = release_handle_q;
  assign idle_o               = idle_q;

  // The destination hint is used up by the destination choice
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{chosen_open.hint, chosen_open.hint_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the open path and the outputs
  `EVB_ASSERT(OutOfOrderOnlyIdOrdered,
              chosen_valid && chosen_open.out_of_order |-> cfg_i.cls[chosen_open.cls].id_ordered)
  `EVB_ASSERT(SelectOfOfferedHead, select_valid |-> (head_ready | head_skip) != '0)
  `EVB_ASSERT(PopMatchesTake, (select_pop != '0) == select_take)
  `EVB_ASSERT(DispatchMatchesGrant, (select_dispatch != '0) == dispatch)
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_choice_checks
    `EVB_ASSERT(ChoiceOfMonitoredClass, chosen[s] |-> monitored_q[closed_cls[s]])
  end
  `EVB_ASSERT(MonTakeOfHead, mon_take |-> mon_head_valid && dest_free[cfg_i.mon_dest])
  `EVB_ASSERT(OneRecordReadPerCycle, $onehot0({dispatch, bypass, mon_take}))
  `EVB_ASSERT_KNOWN(ControlKnown, {event_valid_o, release_valid_o, idle_o})
  `EVB_ASSERT_KNOWN(ReleaseKnown, release_valid_o ? release_handle_o : '0)

`ifndef SYNTHESIS
  // Track which handles are open here, to check closes and releases
  logic [NumHandles-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (chosen_valid) begin
        live_q[chosen_open.handle] <= 1'b1;
      end
      if (release_valid_q) begin
        live_q[release_handle_q] <= 1'b0;
      end
    end
  end

  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_close_checks
    `EVB_ASSERT(CloseOfLiveHandle, close_valid[s] |-> live_q[close_rec[s].handle])
    `EVB_ASSERT(DiscardOfLiveHandle, discard_valid[s] |-> live_q[discard_handle[s]])
  end
  for (genvar d = 0; d < NumDests; d++) begin : gen_done_checks
    `EVB_ASSERT(DoneOfLiveHandle, done_valid_i[d] |-> live_q[done_i[d].handle])
  end
  `EVB_ASSERT(SkipOfLiveHandle, select_valid && select_skip |-> live_q[select_handle])
  `EVB_ASSERT(ReleaseOfLiveHandle, release_valid_q |-> live_q[release_handle_q])
  `EVB_ASSERT(OpenOfFreeHandle, chosen_valid |-> !live_q[chosen_open.handle])
  `EVB_ASSERT(HolderOnlyLive, (u_hold.holder_q & ~live_q) == '0)
  `EVB_ASSERT(KeptOnlyLive, (u_hold.kept & ~live_q) == '0)
  `EVB_ASSERT(FrozenLive, u_hold.frozen_q |-> live_q[u_hold.frozen_handle_q])
  `EVB_ASSERT(
      FreezeOfOfferedRecord,
      spy_freeze |-> record_valid && !record.copy && record.keep && (record.handle == read_primary_handle))
  `EVB_ASSERT(SpyKeepOnlyFreeze, spy_keep == spy_freeze)
  `EVB_ASSERT(
      ReleaseNotHeld,
      release_valid_q |-> !u_hold.holder_q[release_handle_q] && !u_hold.walk_wait_q[release_handle_q] && !u_hold.walk_owed_q[release_handle_q])
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_copy_checks
    `EVB_ASSERT(CopyOfLiveHandle, copy_valid[s] |-> live_q[copy_handle[s]])
  end
`endif

endmodule
