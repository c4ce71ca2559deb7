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
    // The scheduler reads the mode, destinations and class order settings
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Status
    output logic idle_o
);

  localparam int unsigned NumQueues = NumDests * NumClasses;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned NumAppends = 1 + NumCommitSlots;
  localparam int unsigned OpenW = EventIdW + BcidW;
  localparam int unsigned CloseW = 2 * NumPorts + $bits(event_status_t);
  localparam int unsigned GroupSize = (NumHandles < 32) ? NumHandles : 32;
  localparam int unsigned NumGroups = NumHandles / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned MemberW = $clog2(GroupSize);
  localparam int unsigned MaxInflight = 6;
  localparam int unsigned InflightW = $clog2(MaxInflight + 1);

  typedef logic [QueueW-1:0] queue_t;
  typedef logic [InflightW-1:0] inflight_count_t;

  // ID-ordered closes on their way to the queues
  typedef struct packed {
    logic [NumCommitSlots-1:0]    valid;
    handle_t [NumCommitSlots-1:0] handle;
    logic [NumCommitSlots-1:0]    discard;
  } flag_stage_t;

  // Event handed to a destination and not yet reported done
  typedef struct packed {
    handle_t handle;
    class_t  cls;
    logic    bypass;
  } inflight_t;

  typedef struct packed {
    event_id_t event_id;
    bcid_t     bcid;
  } open_fields_t;

  typedef struct packed {
    port_mask_t    received;
    port_mask_t    expected;
    event_status_t status;
  } close_fields_t;

  typedef struct packed {
    logic    valid;
    handle_t handle;
    logic    discard;
    logic    bypass;
  } close_stage_t;

  typedef struct packed {
    logic    valid;
    handle_t handle;
    logic    discard;
    logic    bypass;
    logic    id_ordered;
    queue_t  target;
  } action_stage_t;

  typedef struct packed {
    logic          valid;
    handle_t       handle;
    dest_t         dest;
    class_t        cls;
    logic          bypass;
    close_fields_t fields;
  } dispatch_stage_t;

  // Records per handle
  class_t [NumHandles-1:0] rec_cls_q;
  dest_t [NumHandles-1:0] rec_dest_q;
  logic [NumHandles-1:0] close_slot_q;

  // Open path
  logic chosen_valid;
  // verilator lint_off UNUSEDSIGNAL
  open_rec_t chosen_open;
  // verilator lint_on UNUSEDSIGNAL
  dest_t chosen_dest;
  handle_count_t [NumDests-1:0] load_q;

  // Close path
  close_stage_t [NumCommitSlots-1:0] close_q;
  class_t [NumCommitSlots-1:0] closed_cls;
  dest_t [NumCommitSlots-1:0] closed_dest;
  logic [NumCommitSlots-1:0] bypass_fit;
  logic [NumCommitSlots-1:0] bypass_take;
  logic [NumDests-1:0] dest_backlog;
  logic appends_pending;
  logic bypass;
  handle_t bypass_handle;
  dest_t bypass_dest;
  class_t bypass_cls;
  close_fields_t bypass_fields;
  close_rec_t [NumCommitSlots-1:0] close_rec_q;
  action_stage_t [NumCommitSlots-1:0] action_q;

  // Queues
  logic [NumAppends-1:0] append_valid;
  queue_t [NumAppends-1:0] append_queue;
  handle_t [NumAppends-1:0] append_handle;
  logic [NumAppends-1:0] append_closed;
  logic [NumCommitSlots-1:0] flag_valid;
  handle_t [NumCommitSlots-1:0] flag_handle;
  logic [NumCommitSlots-1:0] flag_discard;
  flag_stage_t [FlagDelay-1:0] flag_delay_q;
  flag_stage_t flag_out;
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
  inflight_count_t [NumDests-1:0] inflight_count_q;
  inflight_t [NumDests-1:0][MaxInflight-1:0] inflight_q;
  logic [NumDests-1:0] offer_pending_q;
  logic [NumDests-1:0] dest_idle;
  logic [NumDests-1:0] dest_free;
  logic [NumDests-1:0] dest_take;
  inflight_t [NumDests-1:0] dest_entry;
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
  logic dispatch;
  logic read_valid;
  handle_t read_handle;
  logic [NumDests-1:0] charge_valid;
  logic [NumDests-1:0][NumClasses-1:0] owed;
  event_rec_t read_event;
  dispatch_stage_t dispatch_wait_q;
  dispatch_stage_t dispatch_read_q;
  logic read_slot_q;
  open_fields_t open_rdata;
  close_fields_t [NumCommitSlots-1:0] close_rdata;
  close_fields_t close_fields;
  logic [NumDests-1:0] event_valid_q;
  event_rec_t [NumDests-1:0] event_q;
  logic [NumDests-1:0] read_offer;

  // Releases
  logic [NumHandles-1:0] release_set;
  logic [NumHandles-1:0] release_pending_q;
  logic [NumGroups-1:0] group_request;
  logic [NumGroups-1:0] group_grant_unused;
  logic group_valid;
  logic [GroupW-1:0] group_index;
  logic [GroupSize-1:0] group_bits;
  logic [MemberW-1:0] member_index;
  handle_t release_pick;
  logic release_valid_q;
  handle_t release_handle_q;
  logic idle_q;
  logic [NumCommitSlots-1:0] close_valid;
  logic [NumCommitSlots-1:0] action_valid;

  // Choose the destination of each opened event
  evb_dest_select u_dest_select (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (cfg_i),
      .valid_i(open_valid_i),
      .open_i (open_i),
      .load_i (load_q),
      .valid_o(chosen_valid),
      .open_o (chosen_open),
      .dest_o (chosen_dest)
  );

  // Keep the open fields for the dispatch
  evb_ram_1r1w #(
      .Depth(NumHandles),
      .Width(OpenW)
  ) u_open_ram (
      .clk_i  (clk_i),
      .re_i   (read_valid),
      .raddr_i(read_handle),
      .rdata_o(open_rdata),
      .we_i   (chosen_valid),
      .waddr_i(chosen_open.handle),
      .wdata_i(open_fields_t'{event_id: chosen_open.event_id, bcid: chosen_open.bcid})
  );

  // Keep the close fields, one memory per commit slot
  for (genvar s = 0; s < NumCommitSlots; s++) begin : gen_close_ram
    evb_ram_1r1w #(
        .Depth(NumHandles),
        .Width(CloseW)
    ) u_close_ram (
        .clk_i(clk_i),
        .re_i(read_valid),
        .raddr_i(read_handle),
        .rdata_o(close_rdata[s]),
        .we_i(close_q[s].valid),
        .waddr_i(close_q[s].handle),
        .wdata_i(close_fields_t
'{
            received: close_rec_q[s].received,
            expected: close_rec_q[s].expected,
            status: close_rec_q[s].status
        }
        )
    );
  end

  // Register the closes, then look up their class and destination
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q     <= '0;
      close_rec_q <= '0;
      action_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        close_q[s].valid <= closed_valid_i[s];
        if (closed_valid_i[s]) begin
          close_q[s].handle  <= closed_i[s].handle;
          close_q[s].discard <= closed_i[s].discard;
          close_q[s].bypass  <= bypass_take[s];
          close_rec_q[s]     <= closed_i[s];
        end
        action_q[s].valid <= close_q[s].valid;
        if (close_q[s].valid) begin
          action_q[s].handle <= close_q[s].handle;
          action_q[s].discard <= close_q[s].discard;
          action_q[s].bypass <= close_q[s].bypass;
          action_q[s].id_ordered <= cfg_i.cls[rec_cls_q[close_q[s].handle]].id_ordered;
          action_q[s].target <= {rec_dest_q[close_q[s].handle], rec_cls_q[close_q[s].handle]};
        end
      end
    end
  end

  // Record the class, destination and close slot of every handle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_cls_q    <= '0;
      rec_dest_q   <= '0;
      close_slot_q <= '0;
    end else begin
      if (chosen_valid) begin
        rec_cls_q[chosen_open.handle]  <= chosen_open.cls;
        rec_dest_q[chosen_open.handle] <= chosen_dest;
      end
      for (int unsigned s = 0; s < NumCommitSlots; s++) begin
        if (close_q[s].valid) begin
          close_slot_q[close_q[s].handle] <= 1'(s);
        end
      end
    end
  end

  // Link ID-ordered events at open and completion-ordered ones at close
  always_comb begin
    append_valid[0]  = chosen_valid && cfg_i.cls[chosen_open.cls].id_ordered &&
        !chosen_open.out_of_order;
    append_queue[0]  = {chosen_dest, chosen_open.cls};
    append_handle[0] = chosen_open.handle;
    append_closed[0] = 1'b0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      append_valid[1+s] = action_q[s].valid && !action_q[s].id_ordered && !action_q[s].discard &&
          !action_q[s].bypass;
      append_queue[1+s] = action_q[s].target;
      append_handle[1+s] = action_q[s].handle;
      append_closed[1+s] = 1'b1;
      flag_valid[s] = action_q[s].valid && action_q[s].id_ordered;
      flag_handle[s] = action_q[s].handle;
      flag_discard[s] = action_q[s].discard;
    end
  end

  // Hold the ID-ordered closes back, so that an older event that opens out of order shortly after
  // a close still reaches the set before the closed event can be offered
  assign fill_valid = chosen_valid && cfg_i.cls[chosen_open.cls].id_ordered &&
      chosen_open.out_of_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_delay_q <= '0;
    end else begin
      flag_delay_q[0] <= '{valid: flag_valid, handle: flag_handle, discard: flag_discard};
      for (int unsigned k = 1; k < FlagDelay; k++) begin
        flag_delay_q[k] <= flag_delay_q[k-1];
      end
    end
  end

  assign flag_out = flag_delay_q[FlagDelay-1];

  always_comb begin
    flags_pending = 1'b0;
    for (int unsigned k = 0; k < FlagDelay; k++) begin
      if (flag_delay_q[k].valid != '0) begin
        flags_pending = 1'b1;
      end
    end
  end

  // Offer a completion-ordered close straight to an idle destination. The destination must be
  // free with no class holding a ready head or a completion-ordered backlog, and no earlier close
  // may still be on its way to a queue, so the bypass never overtakes an event it would follow.
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      dest_backlog[d] = 1'b0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (head_ready[d*NumClasses+c] ||
            (occupied[d*NumClasses+c] && !cfg_i.cls[c].id_ordered)) begin
          dest_backlog[d] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    appends_pending = 1'b0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if ((close_q[s].valid && !close_q[s].bypass) || (action_q[s].valid && !action_q[s].bypass))
      begin
        appends_pending = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      closed_cls[s] = rec_cls_q[closed_i[s].handle];
      closed_dest[s] = rec_dest_q[closed_i[s].handle];
      bypass_fit[s] = closed_valid_i[s] && !closed_i[s].discard &&
          !cfg_i.cls[closed_cls[s]].id_ordered && dest_idle[closed_dest[s]] &&
          !dest_backlog[closed_dest[s]] && !appends_pending;
    end
  end

  // Take the first slot that fits, since the record read has one port
  always_comb begin
    bypass_take = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (bypass_fit[s] && (bypass_take == '0)) begin
        bypass_take[s] = 1'b1;
      end
    end
  end

  always_comb begin
    bypass        = 1'b0;
    bypass_handle = '0;
    bypass_dest   = '0;
    bypass_cls    = '0;
    bypass_fields = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (bypass_take[s]) begin
        bypass = 1'b1;
        bypass_handle = closed_i[s].handle;
        bypass_dest = closed_dest[s];
        bypass_cls = closed_cls[s];
        bypass_fields = '{
            received: closed_i[s].received,
            expected: closed_i[s].expected,
            status: closed_i[s].status
        };
      end
    end
  end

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
      .close_valid_i  (flag_out.valid),
      .close_handle_i (flag_out.handle),
      .close_discard_i(flag_out.discard),
      .pop_valid_i    (select_take),
      .pop_select_i   (select_grant),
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

  // Share each free destination among its ready classes
  for (genvar d = 0; d < NumDests; d++) begin : gen_drr
    logic [NumClasses-1:0][15:0] quantum;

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
        .grant_i       (drr_grant[d]),
        .charge_valid_i(charge_valid[d]),
        .charge_cls_i  (done_i[d].cls),
        .charge_bytes_i(done_i[d].bytes),
        .pick_valid_o  (pick_valid[d]),
        .pick_cls_o    (pick_cls[d])
    );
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
      .advance_i  (!bypass),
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
  assign select_take = select_valid && (select_skip || !bypass);
  assign dispatch = select_valid && !select_skip && !bypass;
  assign read_valid = dispatch || bypass;
  assign read_handle = bypass ? bypass_handle : select_handle;

  always_comb begin
    drr_grant = '0;
    if (dispatch) begin
      drr_grant[select_dest] = 1'b1;
    end
  end

  // A bypassed event had no competitor, so it leaves the deficits alone
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      charge_valid[d] = done_valid_i[d] && !inflight_q[d][0].bypass;
    end
  end

  // Keep the deficit of a class with an uncharged event from a refill reset
  always_comb begin
    owed = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      for (int unsigned k = 0; k < MaxInflight; k++) begin
        if ((inflight_count_q[d] > InflightW'(k)) && !inflight_q[d][k].bypass) begin
          owed[d][inflight_q[d][k].cls] = 1'b1;
        end
      end
    end
  end

  // A destination takes more events while it sends one, so its egress can fetch ahead across
  // short events. The deficits are charged when each event is done, late but exact over time.
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      dest_idle[d] = inflight_count_q[d] == '0;
      dest_free[d] = (inflight_count_q[d] < InflightW'(MaxInflight)) && !offer_pending_q[d];
      dest_take[d] = (dispatch && (select_dest == dest_t'(d))) ||
          (bypass && (bypass_dest == dest_t'(d)));
      dest_entry[d] = bypass ?
      '{handle: bypass_handle, cls: bypass_cls, bypass: 1'b1}
      :
      '{handle: select_handle, cls: select_cls, bypass: 1'b0};
    end
  end

  // Read the record and hand it to the destination
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_wait_q <= '0;
      dispatch_read_q <= '0;
      read_slot_q     <= 1'b0;
    end else begin
      if (bypass) begin
        dispatch_wait_q <= '{
            valid: 1'b1,
            handle: bypass_handle,
            dest: bypass_dest,
            cls: bypass_cls,
            bypass: 1'b1,
            fields: bypass_fields
        };
      end else begin
        dispatch_wait_q <= '{
            valid: dispatch,
            handle: select_handle,
            dest: select_dest,
            cls: select_cls,
            bypass: 1'b0,
            fields: '0
        };
      end
      dispatch_read_q <= dispatch_wait_q;
      read_slot_q <= close_slot_q[dispatch_wait_q.handle];
    end
  end

  assign close_fields = dispatch_read_q.bypass ? dispatch_read_q.fields : close_rdata[read_slot_q];

  assign read_event = '{
          handle: dispatch_read_q.handle,
          event_id: open_rdata.event_id,
          cls: dispatch_read_q.cls,
          dest: dispatch_read_q.dest,
          bcid: open_rdata.bcid,
          received: close_fields.received,
          expected: close_fields.expected,
          status: close_fields.status
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q    <= '0;
      event_q          <= '0;
      inflight_count_q <= '0;
      inflight_q       <= '0;
      offer_pending_q  <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDests; d++) begin
        if (event_valid_q[d] && event_ready_i[d]) begin
          event_valid_q[d] <= 1'b0;
        end

        // Hold a record the destination did not take in the cycle it was read
        if (read_offer[d] && !event_ready_i[d]) begin
          event_valid_q[d] <= 1'b1;
          event_q[d] <= read_event;
        end

        // Track the record on its way until the destination takes it
        if (event_valid_o[d] && event_ready_i[d]) begin
          offer_pending_q[d] <= 1'b0;
        end
        if (dest_take[d]) begin
          offer_pending_q[d] <= 1'b1;
        end

        // Keep the events in flight oldest first, as their dones arrive
        if (done_valid_i[d]) begin
          for (int unsigned k = 0; k + 1 < MaxInflight; k++) begin
            inflight_q[d][k] <= inflight_q[d][k+1];
          end
        end
        if (dest_take[d]) begin
          inflight_q[d][inflight_count_q[d]-InflightW'(done_valid_i[d])] <= dest_entry[d];
        end
        inflight_count_q[d] <= inflight_count_q[d] + InflightW'(dest_take[d]) -
            InflightW'(done_valid_i[d]);
      end
    end
  end

  // Count events queued or being sent per destination
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDests; d++) begin
        handle_count_t sum;
        sum = handle_count_t'(inflight_count_q[d]);
        for (int unsigned c = 0; c < NumClasses; c++) begin
          sum = sum + count[d*NumClasses+c];
        end
        load_q[d] <= sum;
      end
    end
  end

  // Mark handles sent, skipped or discarded at commit for release
  always_comb begin
    release_set = '0;
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      if (action_q[s].valid && !action_q[s].id_ordered && action_q[s].discard) begin
        release_set[action_q[s].handle] = 1'b1;
      end
    end
    if (select_valid && select_skip) begin
      release_set[select_handle] = 1'b1;
    end
    for (int unsigned d = 0; d < NumDests; d++) begin
      if (done_valid_i[d]) begin
        release_set[done_i[d].handle] = 1'b1;
      end
    end
  end

  // Release one marked handle per cycle, a group at a time in turn
  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_request[g] = release_pending_q[g*GroupSize+:GroupSize] != '0;
    end
  end

  evb_rr_arb #(
      .Num(NumGroups)
  ) u_release_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_request),
      .advance_i  (1'b1),
      .gnt_o      (group_grant_unused),
      .gnt_valid_o(group_valid),
      .gnt_index_o(group_index)
  );

  assign group_bits = release_pending_q[(NumGroups>1?int'(group_index) : 0)*GroupSize+:GroupSize];

  always_comb begin
    member_index = '0;
    for (int m = GroupSize - 1; m >= 0; m--) begin
      if (group_bits[m]) begin
        member_index = MemberW'(m);
      end
    end
  end

  assign release_pick = (NumGroups > 1) ? handle_t'({group_index, member_index}) :
      handle_t'(member_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= '0;
      release_valid_q   <= 1'b0;
      release_handle_q  <= '0;
    end else begin
      release_pending_q <= release_pending_q | release_set;
      if (group_valid) begin
        release_pending_q[release_pick] <= 1'b0;
      end
      release_valid_q <= group_valid;
      if (group_valid) begin
        release_handle_q <= release_pick;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumCommitSlots; s++) begin
      close_valid[s]  = close_q[s].valid;
      action_valid[s] = action_q[s].valid;
    end
  end

  // Report idle once nothing is queued, in flight or waiting for release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (occupied == '0) && (dest_idle == '1) && (release_pending_q == '0) &&
          !release_valid_q && !queues_busy && (close_valid == '0) && (action_valid == '0) &&
          !flags_pending && (freed_q == '0) &&
          !chosen_valid && !open_valid_i && (closed_valid_i == '0);
    end
  end

  // Offer a record in the cycle it is read
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      read_offer[d] = dispatch_read_q.valid && (dispatch_read_q.dest == dest_t'(d));
      event_valid_o[d] = event_valid_q[d] || read_offer[d];
      event_o[d] = event_valid_q[d] ? event_q[d] : read_event;
    end
  end

  assign release_valid_o  = release_valid_q;
  assign out_of_order_freed_o = freed_q;
  assign release_handle_o = release_handle_q;
  assign idle_o           = idle_q;

  // The grant vectors repeat the indices
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{group_grant_unused, closed_i[0].reason,
                    closed_i[NumCommitSlots-1].reason, chosen_open.hint, chosen_open.hint_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the handshakes and the handle lifetime
  for (genvar d = 0; d < NumDests; d++) begin : gen_dest_checks
    `EVB_ASSERT(EventHeld,
                event_valid_o[d] && !event_ready_i[d] |=> event_valid_o[d] && $stable(event_o[d]))
    `EVB_ASSERT(DoneOnlyWhenBusy, done_valid_i[d] |-> !dest_idle[d])
    `EVB_ASSERT(DoneMatchesHandle, done_valid_i[d] |-> done_i[d].handle == inflight_q[d][0].handle)
    `EVB_ASSERT(DoneMatchesClass, done_valid_i[d] |-> done_i[d].cls == inflight_q[d][0].cls)
    `EVB_ASSERT(InflightBounded, inflight_count_q[d] <= InflightW'(MaxInflight))
    `EVB_ASSERT(OfferOnlyInFlight, offer_pending_q[d] |-> !dest_idle[d])
    `EVB_ASSERT(OneEventAtATime,
                dispatch_read_q.valid && (dispatch_read_q.dest == dest_t'(d)) |-> !event_valid_q[d])
  end
  `EVB_ASSERT(ReleaseMarkedOnce, (release_set & release_pending_q) == '0)
  `EVB_ASSERT(DispatchToFreeDest, dispatch |-> dest_free[select_dest])
  `EVB_ASSERT(BypassToIdleDest, bypass |-> dest_idle[bypass_dest] && !dest_backlog[bypass_dest])
  `EVB_ASSERT(BypassAloneInFlight, bypass |-> !appends_pending)
  `EVB_ASSERT(OneBypassPerCycle, $onehot0(bypass_take))
  `EVB_ASSERT(OutOfOrderOnlyIdOrdered,
              chosen_valid && chosen_open.out_of_order |-> cfg_i.cls[chosen_open.cls].id_ordered)
  `EVB_ASSERT_INIT(FlagDelayPositive, FlagDelay >= 1)
  `EVB_ASSERT_KNOWN(ControlKnown, {event_valid_o, release_valid_o, idle_o})
  `EVB_ASSERT_KNOWN(ReleaseKnown, release_valid_o ? release_handle_o : '0)
  `EVB_ASSERT_INIT(GroupsCoverHandles, NumGroups * GroupSize == NumHandles)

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
    `EVB_ASSERT(CloseOfLiveHandle, close_q[s].valid |-> live_q[close_q[s].handle])
  end
  `EVB_ASSERT(ReleaseOfLiveHandle, release_valid_q |-> live_q[release_handle_q])
  `EVB_ASSERT(OpenOfFreeHandle, chosen_valid |-> !live_q[chosen_open.handle])
  `EVB_ASSERT(ReleasesMarkLiveHandles, (release_set & ~live_q) == '0)
`endif

endmodule
