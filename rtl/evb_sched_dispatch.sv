// Scheduler dispatch to the destinations

`include "evb_assert.svh"

module evb_sched_dispatch
  import evb_pkg::*;
#(
    localparam int unsigned NumQueues = NumDests * NumClasses
) (
    input logic clk_i,
    input logic rst_ni,

    // Head taken from a queue
    input logic    dispatch_i,
    input handle_t select_handle_i,
    input dest_t   select_dest_i,
    input class_t  select_cls_i,

    // Close offered straight to an idle destination
    input logic          bypass_i,
    input handle_t       bypass_handle_i,
    input dest_t         bypass_dest_i,
    input class_t        bypass_cls_i,
    input port_mask_t    bypass_received_i,
    input port_mask_t    bypass_expected_i,
    input event_status_t bypass_status_i,

    // Copy taken from the monitor queue, routed to the monitoring destination
    input logic    copy_i,
    input handle_t copy_handle_i,
    input dest_t   copy_dest_i,
    input class_t  copy_cls_i,
    input dest_t   copy_header_dest_i,

    // Take one cycle on, for the keep and monitored bits of a primary
    output logic wait_valid_o,
    output logic wait_copy_o,
    input  logic wait_keep_i,
    input  logic wait_monitored_i,

    // Record read one cycle after the dispatch, for the close memory slot
    output handle_t       wait_handle_o,
    input  event_id_t     read_event_id_i,
    input  bcid_t         read_bcid_i,
    input  port_mask_t    read_received_i,
    input  port_mask_t    read_expected_i,
    input  event_status_t read_status_i,

    // Primary whose record is read in this cycle, for the spy's match, and the spy's keep
    output logic    read_primary_o,
    output handle_t read_handle_o,
    output class_t  read_cls_o,
    output dest_t   read_dest_o,
    input  logic    spy_keep_i,

    // Record as it is offered
    output logic       record_valid_o,
    output event_rec_t record_o,

    // Events queued per destination and class
    input handle_count_t [NumQueues-1:0] count_i,

    // Dispatch to the egresses
    output logic         [NumDests-1:0] event_valid_o,
    output event_rec_t   [NumDests-1:0] event_o,
    input  logic         [NumDests-1:0] event_ready_i,
    input  logic         [NumDests-1:0] done_valid_i,
    input  egress_done_t [NumDests-1:0] done_i,

    // Destination state
    output logic          [NumDests-1:0]                 dest_idle_o,
    output logic          [NumDests-1:0]                 dest_free_o,
    output logic          [NumDests-1:0]                 charge_valid_o,
    output logic          [NumDests-1:0][NumClasses-1:0] owed_o,
    output logic          [NumDests-1:0]                 mon_owed_o,
    output logic          [NumDests-1:0]                 done_copy_o,
    output handle_count_t [NumDests-1:0]                 load_o
);

  localparam int unsigned MaxInflight = 6;
  localparam int unsigned InflightW = $clog2(MaxInflight + 1);

  typedef logic [InflightW-1:0] inflight_count_t;

  // Event handed to a destination and not yet reported done
  typedef struct packed {
    handle_t handle;
    class_t  cls;
    logic    bypass;
    logic    copy;
  } inflight_t;

  typedef struct packed {
    port_mask_t    received;
    port_mask_t    expected;
    event_status_t status;
  } close_fields_t;

  typedef struct packed {
    logic          valid;
    handle_t       handle;
    dest_t         dest;
    class_t        cls;
    logic          bypass;
    logic          copy;
    dest_t         header_dest;
    logic          keep;
    logic          monitored;
    close_fields_t fields;
  } dispatch_stage_t;

  inflight_count_t [NumDests-1:0] inflight_count_q;
  inflight_t [NumDests-1:0][MaxInflight-1:0] inflight_q;
  logic [NumDests-1:0] offer_pending_q;
  logic [NumDests-1:0] dest_take;
  inflight_t [NumDests-1:0] dest_entry;
  dispatch_stage_t dispatch_wait_q;
  dispatch_stage_t dispatch_read_q;
  close_fields_t read_fields;
  close_fields_t close_fields;
  event_rec_t read_event;
  logic [NumDests-1:0] event_valid_q;
  event_rec_t [NumDests-1:0] event_q;
  logic [NumDests-1:0] read_offer;
  handle_count_t [NumDests-1:0] load_q;

  // A bypassed event had no competitor, so it leaves the deficits alone
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      charge_valid_o[d] = done_valid_i[d] && !inflight_q[d][0].bypass;
    end
  end

  // Take the copy bit of each done from the events in flight
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      done_copy_o[d] = inflight_q[d][0].copy;
    end
  end

  // Keep the deficit of a class or the monitor queue with an uncharged event from a refill reset
  always_comb begin
    owed_o = '0;
    mon_owed_o = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      for (int unsigned k = 0; k < MaxInflight; k++) begin
        if ((inflight_count_q[d] > InflightW'(k)) && !inflight_q[d][k].bypass) begin
          if (inflight_q[d][k].copy) begin
            mon_owed_o[d] = 1'b1;
          end else begin
            owed_o[d][inflight_q[d][k].cls] = 1'b1;
          end
        end
      end
    end
  end

  // A destination takes more events while it sends one, so its egress can fetch ahead across
  // short events. The deficits are charged when each event is done, late but exact over time.
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      dest_idle_o[d] = inflight_count_q[d] == '0;
      dest_free_o[d] = (inflight_count_q[d] < InflightW'(MaxInflight)) && !offer_pending_q[d];
      dest_take[d] = (dispatch_i && (select_dest_i == dest_t'(d))) ||
          (bypass_i && (bypass_dest_i == dest_t'(d))) ||
          (copy_i && (copy_dest_i == dest_t'(d)));
      if (bypass_i) begin
        dest_entry[d] = '{handle: bypass_handle_i, cls: bypass_cls_i, bypass: 1'b1, copy: 1'b0};
      end else if (copy_i) begin
        dest_entry[d] = '{handle: copy_handle_i, cls: copy_cls_i, bypass: 1'b0, copy: 1'b1};
      end else begin
        dest_entry[d] = '{handle: select_handle_i, cls: select_cls_i, bypass: 1'b0, copy: 1'b0};
      end
    end
  end

  // Read the record and hand it to the destination
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_wait_q <= '0;
      dispatch_read_q <= '0;
    end else begin
      if (bypass_i) begin
        dispatch_wait_q <= '{
            valid: 1'b1,
            handle: bypass_handle_i,
            dest: bypass_dest_i,
            cls: bypass_cls_i,
            bypass: 1'b1,
            copy: 1'b0,
            header_dest: bypass_dest_i,
            keep: 1'b0,
            monitored: 1'b0,
            fields: '{
                received: bypass_received_i,
                expected: bypass_expected_i,
                status: bypass_status_i
            }
        };
      end else if (copy_i) begin
        dispatch_wait_q <= '{
            valid: 1'b1,
            handle: copy_handle_i,
            dest: copy_dest_i,
            cls: copy_cls_i,
            bypass: 1'b0,
            copy: 1'b1,
            header_dest: copy_header_dest_i,
            keep: 1'b1,
            monitored: 1'b1,
            fields: '0
        };
      end else begin
        dispatch_wait_q <= '{
            valid: dispatch_i,
            handle: select_handle_i,
            dest: select_dest_i,
            cls: select_cls_i,
            bypass: 1'b0,
            copy: 1'b0,
            header_dest: select_dest_i,
            keep: 1'b0,
            monitored: 1'b0,
            fields: '0
        };
      end

      // Take the keep and monitored bits of a primary as it passes
      dispatch_read_q <= dispatch_wait_q;
      if (!dispatch_wait_q.copy) begin
        dispatch_read_q.keep      <= wait_keep_i;
        dispatch_read_q.monitored <= wait_monitored_i;
      end
    end
  end

  assign wait_handle_o = dispatch_wait_q.handle;
  assign wait_valid_o = dispatch_wait_q.valid;
  assign wait_copy_o = dispatch_wait_q.copy;

  assign read_fields = '{
          received: read_received_i,
          expected: read_expected_i,
          status: read_status_i
      };
  assign close_fields = dispatch_read_q.bypass ? dispatch_read_q.fields : read_fields;

  assign read_event = '{
          handle: dispatch_read_q.handle,
          event_id: read_event_id_i,
          cls: dispatch_read_q.cls,
          dest: dispatch_read_q.header_dest,
          bcid: read_bcid_i,
          received: close_fields.received,
          expected: close_fields.expected,
          status: close_fields.status,
          copy: dispatch_read_q.copy,
          monitored: dispatch_read_q.monitored,
          keep: dispatch_read_q.keep || spy_keep_i
      };

  assign read_primary_o = dispatch_read_q.valid && !dispatch_read_q.copy;
  assign read_handle_o = dispatch_read_q.handle;
  assign read_cls_o = dispatch_read_q.cls;
  assign read_dest_o = dispatch_read_q.dest;

  assign record_valid_o = dispatch_read_q.valid;
  assign record_o = read_event;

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
          sum = sum + count_i[d*NumClasses+c];
        end
        load_q[d] <= sum;
      end
    end
  end

  assign load_o = load_q;

  // Offer a record in the cycle it is read
  always_comb begin
    for (int unsigned d = 0; d < NumDests; d++) begin
      read_offer[d] = dispatch_read_q.valid && (dispatch_read_q.dest == dest_t'(d));
      event_valid_o[d] = event_valid_q[d] || read_offer[d];
      event_o[d] = event_valid_q[d] ? event_q[d] : read_event;
    end
  end

  // The bytes of a done are charged by the round robin
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{done_i[0].bytes, done_i[NumDests-1].bytes};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the handshakes and the events in flight
  for (genvar d = 0; d < NumDests; d++) begin : gen_dest_checks
    `EVB_ASSERT(EventHeld,
                event_valid_o[d] && !event_ready_i[d] |=> event_valid_o[d] && $stable(event_o[d]))
    `EVB_ASSERT(DoneOnlyWhenBusy, done_valid_i[d] |-> !dest_idle_o[d])
    `EVB_ASSERT(DoneMatchesHandle, done_valid_i[d] |-> done_i[d].handle == inflight_q[d][0].handle)
    `EVB_ASSERT(DoneMatchesClass, done_valid_i[d] |-> done_i[d].cls == inflight_q[d][0].cls)
    `EVB_ASSERT(DoneMatchesCopy, done_valid_i[d] |-> done_i[d].copy == inflight_q[d][0].copy)
    `EVB_ASSERT(InflightBounded, inflight_count_q[d] <= InflightW'(MaxInflight))
    `EVB_ASSERT(OfferOnlyInFlight, offer_pending_q[d] |-> !dest_idle_o[d])
    `EVB_ASSERT(OneEventAtATime,
                dispatch_read_q.valid && (dispatch_read_q.dest == dest_t'(d)) |-> !event_valid_q[d])
  end
  `EVB_ASSERT(DispatchToFreeDest, dispatch_i |-> dest_free_o[select_dest_i])
  `EVB_ASSERT(OneTakePerCycle, $onehot0({dispatch_i, bypass_i, copy_i}))
  `EVB_ASSERT(CopyToFreeDest, copy_i |-> dest_free_o[copy_dest_i])
  `EVB_ASSERT(WaitKeepOnlyPrimary, wait_keep_i |-> dispatch_wait_q.valid && !dispatch_wait_q.copy)
  `EVB_ASSERT(SpyKeepOnlyPrimary, spy_keep_i |-> read_primary_o)
  `EVB_ASSERT_KNOWN(EventValidKnown, event_valid_o)

endmodule
