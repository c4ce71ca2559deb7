// Scheduler testbench

module tb_evb_sched;
  import evb_pkg::*;

  localparam int unsigned MinCloseDelay = 8;
  localparam int unsigned TimeoutCycles = 3_000_000;

  // Cycles with events waiting and no handle released before a run is called stuck, far longer
  // than the slowest event takes at the heaviest stall
  localparam int unsigned StuckCycles = 20_000;

  // Close in to the event taken by an idle, ready output, counted as check_dispatch does
  localparam int unsigned IdleCloseToTakeMax = 2;

  // Earliest take of an ID-ordered event after its close, from the specification
  localparam int unsigned IdOrderedCloseToTakeMin = 16;

  // Cycles by which a record reaches its output after the scheduler takes it, the same lag as
  // IdleCloseToTakeMax; a copy done within this many cycles before the primary is offered may
  // count as before or after the primary's dispatch
  localparam int unsigned OfferLag = 2;

  typedef struct {
    bit          live;
    int          serial;
    open_rec_t   open;
    longint      open_cycle;
    int          want_dest;
    bit          close_queued;
    bit          closed;
    int          close_serial;
    longint      close_cycle;
    close_rec_t  rec;
    bit          sent;
    bit          done;
    dest_t       dest;
    int unsigned bytes;
    bit          ooo;
    // Monitoring
    bit          chosen;
    bit          mon_only;
    bit          copied;
    bit          copy_offered;
    bit          copy_sent;
    bit          copy_done;
    longint      copy_done_cycle;
    bit          offered;
    longint      offer_cycle;
    bit          keep;
    bit          walk_issued;
    bit          walk_done;
    // Spy
    bit          frozen;
    bit          unfrozen;
    longint      unfreeze_cycle;
    bit          spy_returned;
  } event_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic open_valid;
  open_rec_t open_rec;
  logic [NumCommitSlots-1:0] closed_valid;
  close_rec_t [NumCommitSlots-1:0] closed;
  logic [NumDests-1:0] event_valid;
  event_rec_t [NumDests-1:0] event_rec;
  logic [NumDests-1:0] event_ready;
  logic [NumDests-1:0] done_valid;
  egress_done_t [NumDests-1:0] done;
  logic release_valid;
  handle_t release_handle;
  side_count_t [NumClasses-1:0] out_of_order_freed;
  logic idle;
  logic run_start;
  cell_count_t mon_room;
  logic [NumCommitSlots-1:0] mon_charge_valid;
  cell_count_t [NumCommitSlots-1:0] mon_charge_cells;
  logic mon_return_valid;
  cell_count_t mon_return_cells;
  mon_stat_t mon_stat;
  spy_ctrl_t spy_ctrl;
  cell_count_t spy_room;
  logic spy_charge_valid;
  cell_count_t spy_charge_cells;
  logic spy_return_valid;
  cell_count_t spy_return_cells;
  logic spy_freeze_valid;
  event_rec_t spy_freeze;
  logic spy_miss;
  logic spy_armed;
  logic spy_frozen;
  cell_count_t hold_leak_cells;
  logic release_walk_valid;
  walk_job_t release_walk;
  logic release_walk_ready;
  logic walk_done_valid;
  walk_done_t walk_done;

  // Test settings
  string test_name;
  int seed;
  int num_events;
  int discard_pct;
  int stall_pct;
  bit ahead;

  // Reference state
  event_t events[NumHandles];
  handle_t free_handles[$];
  open_rec_t open_requests[$];
  close_rec_t close_requests[$];
  int open_serial;
  int close_serial;
  event_id_t next_id;
  int last_open_serial[NumDests][NumClasses];
  bit last_sent_valid[NumDests][NumClasses];
  event_id_t last_sent_id[NumDests][NumClasses];
  handle_t sent_order[NumDests][NumClasses][$];
  int last_close_serial[NumDests][NumClasses];
  int unsigned event_bytes[NumHandles];
  longint cycle;
  longint min_latency;
  bit measure_latency;
  longint max_latency;
  int errors;
  int opened;
  int sent_count;
  int discarded;
  int released;
  int policy_checked[3];
  longint unsigned class_bytes[NumClasses];
  bit egress_hold[NumDests];

  // Out-of-order places as the ID lane counts them, and the spare IDs left by the ID generator
  int ooo_pct;
  int ooo_held;
  int ooo_held_max;
  int ooo_refused;
  int ooo_opened[NumClasses];
  int ooo_closed[NumClasses];
  int ooo_freed[NumClasses];
  event_id_t spare_ids[$];
  bit newest_valid[NumClasses];
  event_id_t newest_opened[NumClasses];
  bit close_mark_valid[NumClasses];
  event_id_t close_mark[NumClasses];

  // Spy model: arming, the frozen event, charges, and the matches waiting for their fit check
  typedef enum int {
    MeetNone,
    MeetArm,
    MeetDisarm,
    MeetRelease
  } spy_meet_e;

  typedef struct {
    longint  cycle;
    handle_t handle;
    class_t  cls;
    longint  room;
    bit      froze;
  } spy_fit_t;

  typedef struct {
    handle_t     handle;
    longint      due;
    cell_count_t unreached;
  } walk_return_t;

  spy_ctrl_t spy_ctrl_q;
  spy_meet_e spy_meet;
  int spy_meets[4];
  handle_t spy_release_with;
  bit spy_release_with_done;
  bit spy_release_with_copy;
  int spy_release_delay;
  logic spy_done_hit;
  logic [3:0] spy_done_hits_q;
  int spy_release_done_meets;
  int spy_release_copy_meets;
  int spy_fits_with_copies;
  bit spy_model_armed;
  bit spy_model_frozen;
  handle_t spy_model_handle;
  bit spy_judged;
  bit spy_judged_freeze;
  handle_t spy_judged_handle;
  spy_fit_t spy_fits[$];
  walk_return_t walk_done_sent[$];
  longint spy_cap;
  longint spy_shared;
  longint spy_charged;
  longint spy_total_charged;
  longint spy_total_returned;
  int spy_freezes;
  int spy_misses;
  int spy_returns;
  int spy_matches_frozen;

  // Egress models, each holding one event being sent and, ahead, one more taken early
  bit egress_busy[NumDests];
  int egress_left[NumDests];
  handle_t egress_handle[NumDests];
  bit egress_next_valid[NumDests];
  handle_t egress_next_handle[NumDests];
  bit egress_copy[NumDests];
  bit egress_next_copy[NumDests];
  int back_to_back;
  int dones;

  evb_sched dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .run_start_i         (run_start),
      .open_valid_i        (open_valid),
      .open_i              (open_rec),
      .closed_valid_i      (closed_valid),
      .closed_i            (closed),
      .event_valid_o       (event_valid),
      .event_o             (event_rec),
      .event_ready_i       (event_ready),
      .done_valid_i        (done_valid),
      .done_i              (done),
      .release_valid_o     (release_valid),
      .release_handle_o    (release_handle),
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
      .walk_done_valid_i   (walk_done_valid),
      .walk_done_i         (walk_done),
      .idle_o              (idle)
  );

  `include "tb_evb_sched_monitor.svh"
  `include "tb_evb_sched_spy.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Report a mismatch
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("tb_evb_sched: cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Enabled destinations in ascending order, an empty mask meaning destination 0
  function automatic int enabled_count();
    int n;
    n = 0;
    for (int d = 0; d < NumDests; d++) begin
      if (cfg.dest_enable[d] || (cfg.dest_enable == '0 && d == 0)) n++;
    end
    return n;
  endfunction

  function automatic bit dest_enabled(int d);
    return cfg.dest_enable[d] || (cfg.dest_enable == '0 && d == 0);
  endfunction

  function automatic int modulo_dest(event_id_t id);
    int k;
    k = int'(id % enabled_count());
    for (int d = 0; d < NumDests; d++) begin
      if (dest_enabled(d)) begin
        if (k == 0) return d;
        k--;
      end
    end
    return -1;
  endfunction

  // Destination the specification fixes, or -1 where any enabled one is allowed
  function automatic int expected_dest(open_rec_t rec);
    case (cfg.cls[rec.cls].policy)
      PolicyHint:
      return (rec.hint_valid && cfg.mode == ModeTrigger) ? int'(rec.hint) : modulo_dest(
          rec.event_id
      );
      PolicyLeastLoaded: return -1;
      default: return modulo_dest(rec.event_id);
    endcase
  endfunction

  // Queue an open of a new event on a free handle
  function automatic handle_t request_open(class_t cls, int unsigned bytes);
    open_rec_t rec;
    handle_t   h;
    h = free_handles.pop_front();
    rec.handle = h;
    rec.event_id = next_id;
    begin
      int unsigned step;
      step = $urandom_range(3, 1);
      for (int unsigned k = 1; k < step; k++) begin
        spare_ids.push_back(next_id + event_id_t'(k));
        if (spare_ids.size() > 64) void'(spare_ids.pop_front());
      end
      next_id += step;
    end
    note_open(cls, rec.event_id);
    rec.cls = cls;
    rec.bcid = bcid_t'($urandom);
    rec.hint = dest_t'($urandom);
    rec.hint_valid = chance(70);
    rec.out_of_order = 1'b0;
    open_requests.push_back(rec);
    event_bytes[h] = bytes;
    return h;
  endfunction

  // Note the newest ID opened in each class
  function automatic void note_open(class_t cls, event_id_t id);
    if (!newest_valid[cls] || id_newer(id, newest_opened[cls])) begin
      newest_valid[cls]  = 1;
      newest_opened[cls] = id;
    end
  endfunction

  // Queue an open with a chosen ID, out of order if it is older than the newest of its class
  function automatic handle_t request_open_id(class_t cls, event_id_t id, int unsigned bytes);
    open_rec_t rec;
    handle_t   h;
    h = free_handles.pop_front();
    rec.handle = h;
    rec.event_id = id;
    rec.cls = cls;
    rec.bcid = bcid_t'($urandom);
    rec.hint = dest_t'($urandom);
    rec.hint_valid = chance(70);
    rec.out_of_order = cfg.cls[cls].id_ordered && newest_valid[cls] &&
        id_newer(newest_opened[cls], id);
    if (rec.out_of_order) begin
      if (ooo_held >= int'(NumSideEntries)) fail("out-of-order open with no place left");
      ooo_held++;
      if (ooo_held > ooo_held_max) ooo_held_max = ooo_held;
      ooo_opened[cls]++;
    end
    note_open(cls, id);
    open_requests.push_back(rec);
    event_bytes[h] = bytes;
    return h;
  endfunction

  // An out-of-order open of this ID is legal while it has a place and no newer event of its class
  // has been closed, since a close moves the watermark past it
  function automatic bit ooo_allowed(class_t cls, event_id_t id);
    return cfg.cls[cls].id_ordered && (ooo_held < int'(NumSideEntries)) && newest_valid[cls] &&
        id_newer(newest_opened[cls], id) &&
        (!close_mark_valid[cls] || id_newer(id, close_mark[cls]));
  endfunction

  // Open a spare ID out of order if one is legal
  function automatic bit try_open_ooo(class_t cls, output handle_t h);
    foreach (spare_ids[i]) begin
      if (ooo_allowed(cls, spare_ids[i])) begin
        h = request_open_id(cls, spare_ids[i], $urandom_range(8000, 32));
        spare_ids.delete(i);
        return 1;
      end
    end
    if (cfg.cls[cls].id_ordered && ooo_held >= int'(NumSideEntries)) ooo_refused++;
    return 0;
  endfunction

  // Queue the close of an open event
  function automatic void request_close(handle_t h, bit discard);
    close_rec_t rec;
    class_t cls;
    cls = events[h].live ? events[h].open.cls : class_t'(0);
    foreach (open_requests[i]) begin
      if (open_requests[i].handle == h) cls = open_requests[i].cls;
    end
    if (!close_mark_valid[cls] || id_newer(id_of(h), close_mark[cls])) begin
      close_mark_valid[cls] = 1;
      close_mark[cls] = id_of(h);
    end
    rec.handle = h;
    rec.reason = discard ? CloseTimedOut : CloseCompleted;
    rec.discard = discard;
    rec.received = port_mask_t'($urandom);
    rec.expected = rec.received | port_mask_t'($urandom);
    rec.status = event_status_t'($urandom);
    events[h].close_queued = 1;
    close_requests.push_back(rec);
  endfunction

  // ID of an event opened or about to be
  function automatic event_id_t id_of(handle_t h);
    foreach (open_requests[i]) begin
      if (open_requests[i].handle == h) return open_requests[i].event_id;
    end
    return events[h].open.event_id;
  endfunction

  // Drive the queued opens and closes, one open and two closes per cycle
  always @(posedge clk) begin
    logic [NumCommitSlots-1:0] copy_wanted;
    if (rst_n) begin
      cycle <= cycle + 1;
      open_valid <= 1'b0;
      open_rec <= open_rec_t'({$urandom, $urandom});
      closed_valid <= '0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        closed[s] <= close_rec_t'({$urandom, $urandom});
      end

      if (open_requests.size() != 0 && chance(80)) begin
        open_rec_t rec;
        rec = open_requests.pop_front();
        open_valid <= 1'b1;
        open_rec   <= rec;
        events[rec.handle].live = 1;
        events[rec.handle].serial = open_serial++;
        events[rec.handle].open = rec;
        events[rec.handle].open_cycle = cycle + 1;
        events[rec.handle].want_dest = expected_dest(rec);
        events[rec.handle].close_queued = 0;
        events[rec.handle].closed = 0;
        events[rec.handle].sent = 0;
        events[rec.handle].done = 0;
        events[rec.handle].bytes = event_bytes[rec.handle];
        events[rec.handle].ooo = rec.out_of_order;
        clear_mon_fields(rec.handle);
        opened++;
      end

      copy_wanted = '0;
      for (int s = 0; s < NumCommitSlots; s++) begin
        if (close_requests.size() != 0 &&
            cycle + 1 >= events[close_requests[0].handle].open_cycle + MinCloseDelay &&
            events[close_requests[0].handle].live) begin
          close_rec_t rec;
          rec = close_requests.pop_front();
          closed_valid[s] <= 1'b1;
          closed[s] <= rec;
          events[rec.handle].closed = 1;
          events[rec.handle].close_serial = close_serial++;
          events[rec.handle].close_cycle = cycle + 1;
          events[rec.handle].rec = rec;
          model_choice(rec.handle, rec.discard);
          copy_wanted[s] = events[rec.handle].chosen && !events[rec.handle].mon_only;
          if (rec.discard) discarded++;
          if (events[rec.handle].ooo) ooo_closed[events[rec.handle].open.cls]++;
        end
      end
      if (copy_wanted == '1) paired_choices++;
    end
  end

  // Check a dispatched event and its order within its queue
  function automatic void check_dispatch(int d, event_rec_t rec);
    event_t e;
    int c;
    e = events[rec.handle];
    c = int'(rec.cls);
    if (rec.copy) begin
      check_copy(d, rec);
      return;
    end
    check_primary_bits(d, rec);
    if (!e.live || !e.closed || e.sent || e.rec.discard) begin
      fail($sformatf(
           "dispatch of handle %0d live %0d closed %0d sent %0d discard %0d",
           rec.handle,
           e.live,
           e.closed,
           e.sent,
           e.rec.discard
           ));
      return;
    end
    if (rec.event_id !== e.open.event_id || rec.cls !== e.open.cls || rec.bcid !== e.open.bcid ||
        rec.dest !== dest_t'(d) || rec.received !== e.rec.received ||
        rec.expected !== e.rec.expected || rec.status !== e.rec.status) begin
      fail($sformatf("record of handle %0d: got %p", rec.handle, rec));
    end
    if (e.want_dest >= 0 && e.want_dest != d) begin
      fail($sformatf("handle %0d went to destination %0d, expected %0d", rec.handle, d, e.want_dest
           ));
    end
    if (!dest_enabled(
            d
        ) && !(cfg.cls[c].policy == PolicyHint && e.open.hint_valid &&
               cfg.mode == ModeTrigger)) begin
      fail($sformatf("handle %0d went to disabled destination %0d", rec.handle, d));
    end
    policy_checked[cfg.cls[c].policy]++;
    if (cfg.cls[c].id_ordered) begin
      // Ascending IDs, with no older event of the queue still waiting unless it was discarded
      if (last_sent_valid[d][c] && !id_newer(rec.event_id, last_sent_id[d][c])) begin
        fail($sformatf(
             "ID order broken on destination %0d class %0d: %08h after %08h",
             d,
             c,
             rec.event_id,
             last_sent_id[d][c]
             ));
      end
      for (int h = 0; h < NumHandles; h++) begin
        if (handle_t'(h) != rec.handle && events[h].live && !events[h].sent &&
            events[h].open.cls == rec.cls && events[h].want_dest == d &&
            !(events[h].closed && events[h].rec.discard) &&
            id_newer(
                rec.event_id, events[h].open.event_id
            )) begin
          fail($sformatf(
               "event %08h sent on destination %0d ahead of older event %08h",
               rec.event_id,
               d,
               events[h].open.event_id
               ));
        end
      end
      if (cycle - e.close_cycle < IdOrderedCloseToTakeMin) begin
        fail($sformatf(
             "ID-ordered event %08h taken %0d cycles after its close",
             rec.event_id,
             cycle - e.close_cycle
             ));
      end
      last_sent_valid[d][c] = 1;
      last_sent_id[d][c] = rec.event_id;
      last_open_serial[d][c] = e.serial;
    end else begin
      if (e.close_serial <= last_close_serial[d][c]) begin
        fail($sformatf("completion order broken on destination %0d class %0d", d, c));
      end
      last_close_serial[d][c] = e.close_serial;
    end
    if (cycle - e.close_cycle < min_latency) min_latency = cycle - e.close_cycle;
    if (measure_latency && cycle - e.close_cycle > max_latency) begin
      max_latency = cycle - e.close_cycle;
    end
    events[rec.handle].sent = 1;
    events[rec.handle].dest = dest_t'(d);
    sent_order[d][c].push_back(rec.handle);
    sent_count++;
  endfunction

  // Model the egresses and watch the releases
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDests; d++) begin
        done_valid[d] <= 1'b0;
        done[d] <= egress_done_t'({$urandom, $urandom});
        if (event_valid[d]) note_offer(d, event_rec[d]);
        if (event_valid[d] && event_ready[d] && egress_busy[d]) begin
          check_dispatch(d, event_rec[d]);
          egress_next_valid[d]  = 1;
          egress_next_handle[d] = event_rec[d].handle;
          egress_next_copy[d]   = event_rec[d].copy;
        end else if (event_valid[d] && event_ready[d]) begin
          check_dispatch(d, event_rec[d]);
          egress_busy[d]   = 1;
          egress_handle[d] = event_rec[d].handle;
          egress_copy[d]   = event_rec[d].copy;
          egress_left[d]   = events[event_rec[d].handle].bytes / BeatBytes;
        end
        if (egress_busy[d] && !egress_hold[d]) begin
          if (egress_left[d] > 0) begin
            egress_left[d]--;
          end else begin
            egress_done_t rec;
            rec.handle = egress_handle[d];
            rec.cls = events[egress_handle[d]].open.cls;
            rec.copy = egress_copy[d];
            rec.bytes = event_bytes_t'(events[egress_handle[d]].bytes);
            done_valid[d] <= 1'b1;
            done[d] <= rec;
            if (rec.copy) begin
              note_copy_done(rec.handle);
              mon_bytes += rec.bytes;
            end else begin
              events[egress_handle[d]].done = 1;
              class_bytes[rec.cls] += rec.bytes;
            end
            egress_busy[d] = 0;
            dones++;

            // Start the event taken ahead in the next cycle
            if (egress_next_valid[d]) begin
              egress_busy[d] = 1;
              egress_handle[d] = egress_next_handle[d];
              egress_copy[d] = egress_next_copy[d];
              egress_left[d] = events[egress_next_handle[d]].bytes / BeatBytes;
              egress_next_valid[d] = 0;
              back_to_back++;
            end
          end
        end
        event_ready[d] <= (!egress_busy[d] || (ahead && !egress_next_valid[d])) && !chance(
            stall_pct
        ) && !egress_refuse[d];
      end
      spy_step();

      // Return the freed out-of-order places, never more than were closed
      for (int c = 0; c < NumClasses; c++) begin
        ooo_freed[c] += int'(out_of_order_freed[c]);
        ooo_held -= int'(out_of_order_freed[c]);
        if (ooo_freed[c] > ooo_closed[c]) begin
          fail($sformatf(
               "class %0d: %0d out-of-order places freed, only %0d closed",
               c,
               ooo_freed[c],
               ooo_closed[c]
               ));
        end
      end

      if (release_valid) begin
        event_t e;
        e = events[release_handle];
        if (!e.live) begin
          fail($sformatf("release of handle %0d that is not in use", release_handle));
        end else if (!((e.closed && e.rec.discard) || e.done)) begin
          fail($sformatf(
               "early release of handle %0d closed %0d done %0d", release_handle, e.closed, e.done
               ));
        end else if (e.copied && (!e.copy_done || (e.keep && !e.walk_done))) begin
          fail($sformatf(
               "release of handle %0d with copy done %0d, keep %0d, walk done %0d",
               release_handle,
               e.copy_done,
               e.keep,
               e.walk_done
               ));
        end else if (e.frozen && (!e.unfrozen || !e.walk_done || !e.spy_returned)) begin
          fail($sformatf(
               "release of frozen handle %0d with release %0d, walk done %0d, charge returned %0d",
               release_handle,
               e.unfrozen,
               e.walk_done,
               e.spy_returned
               ));
        end else begin
          events[release_handle].live = 0;
          free_handles.push_back(release_handle);
          released++;
        end
      end
    end
  end

  // Set up one class
  function automatic void set_class(int c, bit id_ordered, dest_policy_e policy, int quantum);
    cfg.cls[c].id_ordered = id_ordered;
    cfg.cls[c].policy = policy;
    cfg.cls[c].quantum = 16'(quantum);
  endfunction

  // Wait until every event has been released
  task automatic drain(string what);
    longint start;
    start = cycle;
    while ((released < opened || open_requests.size() != 0 || close_requests.size() != 0) &&
           cycle < start + TimeoutCycles) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (released != opened || open_requests.size() != 0) begin
      fail($sformatf("%s: %0d opened, %0d released", what, opened, released));
    end
    if (!idle) fail($sformatf("%s: scheduler not idle after draining", what));
    check_mon_drained(what);
    check_spy_drained(what);
    for (int c = 0; c < NumClasses; c++) begin
      if (ooo_freed[c] != ooo_opened[c]) begin
        fail($sformatf(
             "%s: class %0d opened %0d out of order, %0d places freed",
             what,
             c,
             ooo_opened[c],
             ooo_freed[c]
             ));
      end
    end
    if (ooo_held != 0) fail($sformatf("%s: %0d out-of-order places still held", what, ooo_held));
    $display("tb_evb_sched: %s drained at cycle %0d: %0d opened, %0d sent, %0d discarded", what,
             cycle, opened, sent_count, discarded);
  endtask

  // Random opens and closes of the configured classes
  task automatic random_traffic(int count);
    int issued;
    handle_t open_list[$];
    issued = 0;
    while (issued < count || open_list.size() != 0) begin
      @(posedge clk);
      if (issued < count && free_handles.size() > 4 && open_requests.size() < 4 && chance(40)) begin
        class_t  cls;
        handle_t h;
        cls = class_t'($urandom);
        if (!(chance(ooo_pct) && try_open_ooo(cls, h))) begin
          h = request_open(cls, $urandom_range(8000, 32));
        end
        open_list.push_back(h);
        issued++;
        if (issued % 500 == 0) begin
          $display("tb_evb_sched: %0d of %0d events opened, %0d sent, %0d released", issued, count,
                   sent_count, released);
        end
      end
      if (open_list.size() != 0 && close_requests.size() < 6 && chance(45)) begin
        int pick;
        pick = $urandom_range(open_list.size() - 1);
        if (events[open_list[pick]].live && cycle >= events[open_list[pick]].open_cycle) begin
          request_close(open_list[pick], chance(discard_pct));
          open_list.delete(pick);
        end
      end
    end
  endtask

  // Design-review case: a discarded middle event of an ID-ordered queue
  task automatic directed_discard_middle();
    handle_t a;
    handle_t b;
    handle_t c;
    handle_t d;
    int dest;
    cfg.dest_enable = 4'b0100;
    dest = 2;
    set_class(1, 1, PolicyModulo, 4096);
    a = request_open(1, 2048);
    b = request_open(1, 2048);
    c = request_open(1, 2048);
    repeat (20) @(posedge clk);

    // Send A and keep its destination busy
    egress_hold[dest] = 1;
    request_close(a, 0);
    while (!events[a].sent) @(posedge clk);
    $display("tb_evb_sched: A sent and held on destination %0d", dest);

    // Discard B while A is held, then close C
    request_close(b, 1);
    request_close(c, 0);
    repeat (40) @(posedge clk);
    if (events[c].sent) fail("C sent while A held its destination");
    if (events[b].live) begin
      fail("discarded B not released while A was held");
    end

    // Reuse B's handle at once for a later event of the same queue
    for (int i = 0; i < free_handles.size(); i++) begin
      if (free_handles[i] == b) begin
        free_handles.delete(i);
        break;
      end
    end
    free_handles.push_front(b);
    d = request_open(1, 1024);
    if (d != b) fail("handle B was not reused");
    repeat (20) @(posedge clk);
    request_close(d, 0);
    repeat (20) @(posedge clk);
    if (events[c].sent || events[d].sent) fail("later events sent while A held");

    // Let A finish, then C and D must follow in ID order
    egress_hold[dest] = 0;
    drain("discarded middle event");
    if (!events[c].done || !events[d].done) fail("C or D not sent after A");
    if (last_open_serial[dest][1] != events[d].serial) fail("D was not the last sent");
  endtask

  // Forget the out-of-order state, as a reset does
  function automatic void clear_ooo_model();
    ooo_held  = 0;
    spare_ids = {};
    for (int c = 0; c < NumClasses; c++) begin
      ooo_opened[c] = 0;
      ooo_closed[c] = 0;
      ooo_freed[c] = 0;
      newest_valid[c] = 0;
      close_mark_valid[c] = 0;
    end
    for (int d = 0; d < NumDests; d++) begin
      for (int c = 0; c < NumClasses; c++) begin
        last_sent_valid[d][c] = 0;
        sent_order[d][c] = {};
      end
    end
  endfunction

  // Wait until the queued opens have reached the scheduler
  task automatic wait_opens();
    while (open_requests.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Compare the events sent from one queue with the model's order: ascending IDs in serial
  // arithmetic, discarded events left out
  task automatic expect_order(int d, int c, handle_t handles[$], string what);
    handle_t expected[$];
    handle_t got[$];
    expected = {};
    foreach (handles[i]) begin
      if (!events[handles[i]].rec.discard) expected.push_back(handles[i]);
    end
    for (int i = 0; i < expected.size(); i++) begin
      for (int j = i + 1; j < expected.size(); j++) begin
        if (id_newer(events[expected[i]].open.event_id, events[expected[j]].open.event_id)) begin
          handle_t t;
          t = expected[i];
          expected[i] = expected[j];
          expected[j] = t;
        end
      end
    end
    got = sent_order[d][c];
    if (got.size() != expected.size()) begin
      fail($sformatf("%s: %0d events sent, expected %0d", what, got.size(), expected.size()));
    end
    for (int i = 0; i < got.size() && i < expected.size(); i++) begin
      $display("tb_evb_sched: %s: sent %0d is %08h%s, expected %08h", what, i,
               events[got[i]].open.event_id, events[got[i]].ooo ? " (out of order)" : "",
               events[expected[i]].open.event_id);
      if (got[i] != expected[i]) begin
        fail($sformatf(
             "%s: event %0d sent is %08h, expected %08h",
             what,
             i,
             events[got[i]].open.event_id,
             events[expected[i]].open.event_id
             ));
      end
    end
    sent_order[d][c] = {};
  endtask

  // One ID-ordered queue: three linked events, then three older events that open out of order,
  // closed in an order that makes each of them hold the queue back for a while
  task automatic out_of_order_ahead(event_id_t base, string what);
    handle_t h[$];
    int order[6] = '{2, 5, 1, 3, 0, 4};
    clear_ooo_model();
    cfg.mode = ModeData;
    cfg.dest_enable = 4'b0001;
    set_class(1, 1, PolicyModulo, 8192);
    h.push_back(request_open_id(1, base + 10, 512));
    h.push_back(request_open_id(1, base + 20, 512));
    h.push_back(request_open_id(1, base + 30, 512));
    h.push_back(request_open_id(1, base + 15, 512));
    h.push_back(request_open_id(1, base + 5, 512));
    h.push_back(request_open_id(1, base + 25, 512));
    wait_opens();
    for (int i = 3; i < 6; i++) begin
      if (!events[h[i]].ooo) fail($sformatf("%s: open %0d not out of order", what, i));
    end
    foreach (order[i]) begin
      request_close(h[order[i]], 0);
      repeat ($urandom_range(40, 1)) @(posedge clk);
    end
    drain(what);
    expect_order(0, 1, h, what);
  endtask

  // Out-of-order events that time out: one discarded, skipped in its place, and one forwarded,
  // sent in its place and holding the newer events back until it closes
  task automatic out_of_order_timeout();
    handle_t a;
    handle_t b;
    handle_t c;
    handle_t x;
    handle_t y;
    handle_t h [$];
    cfg.mode = ModeData;
    cfg.dest_enable = 4'b0001;
    set_class(1, 1, PolicyModulo, 8192);
    a = request_open_id(1, 32'h100, 512);
    b = request_open_id(1, 32'h120, 512);
    c = request_open_id(1, 32'h130, 512);
    x = request_open_id(1, 32'h118, 512);
    y = request_open_id(1, 32'h110, 512);
    h = '{a, b, c, x, y};
    wait_opens();

    // Discard X while A, B and C close; Y stays open
    request_close(x, 1);
    request_close(a, 0);
    request_close(b, 0);
    request_close(c, 0);
    repeat (200) @(posedge clk);
    if (!events[a].sent) fail("A not sent while Y was open");
    if (events[b].sent || events[c].sent) fail("B or C sent while the older Y was open");
    if (events[x].sent) fail("discarded X was sent");
    if (!events[x].live) begin
      fail("discarded X released before its place, behind the open Y");
    end
    $display("tb_evb_sched: timeout case: A sent, B and C held by open Y, X kept until skipped");

    // Forward Y as a partial event
    request_close(y, 0);
    drain("out-of-order timeout");
    expect_order(0, 1, h, "out-of-order timeout");
  endtask

  // A full set: out-of-order events of two classes on two destinations, held behind the oldest
  // event of each queue, which stays open; then more out-of-order opens as places free
  task automatic out_of_order_full();
    handle_t oldest[$];
    handle_t waiting[$];
    handle_t all[NumClasses][$];
    int rounds;
    cfg.mode = ModeData;
    cfg.dest_enable = 4'b0011;
    set_class(1, 1, PolicyModulo, 8192);
    set_class(3, 1, PolicyModulo, 8192);

    // Leave gaps in each queue, even IDs going to destination 0 and odd ones to destination 1,
    // and fill every place out of order
    for (int k = 0; k < 5; k++) begin
      for (int c = 1; c < NumClasses; c += 2) begin
        all[c].push_back(request_open_id(class_t'(c), 32'h1000 + 32'(64 * k), 1024));
        if (k == 0) oldest.push_back(all[c][$]);
        all[c].push_back(request_open_id(class_t'(c), 32'h1001 + 32'(64 * k), 1024));
        if (k == 0) oldest.push_back(all[c][$]);
      end
    end
    for (int k = 0; k < int'(NumSideEntries); k++) begin
      class_t cls;
      cls = ((k / 2) % 2 == 0) ? class_t'(1) : class_t'(3);
      all[cls].push_back(request_open_id(cls, 32'h1008 + 32'(64 * (k / 4) + k % 4), 1024));
    end
    wait_opens();
    if (ooo_held != int'(NumSideEntries)) fail($sformatf("set holds %0d, not full", ooo_held));
    if (ooo_allowed(1, 32'h1001)) fail("model allows an open with the set full");

    // Close all but the oldest of each queue, which keeps every place
    foreach (all[c]) begin
      foreach (all[c][i]) begin
        if (!(all[c][i] inside {oldest})) request_close(all[c][i], 0);
      end
    end
    repeat (300) @(posedge clk);
    for (int c = 0; c < NumClasses; c++) begin
      if (ooo_freed[c] != 0) fail("place freed while the oldest event of its queue is open");
    end
    if (sent_count != 0) fail("event sent while the oldest event of its queue is open");
    $display("tb_evb_sched: set full with %0d places held behind four open events", ooo_held);
    foreach (oldest[i]) request_close(oldest[i], 0);

    // Open more out-of-order events as places free
    rounds = 0;
    for (int k = 0; k < 2 * int'(NumSideEntries); k++) begin
      class_t cls;
      event_id_t id;
      handle_t hn;
      cls = (k % 2 == 0) ? class_t'(1) : class_t'(3);
      id  = 32'h2000 + 32'(16 * k);
      hn  = request_open_id(cls, id + 8, 1024);
      all[cls].push_back(hn);
      while (!ooo_allowed(
          cls, id + 4
      )) begin
        ooo_refused++;
        @(posedge clk);
      end
      all[cls].push_back(request_open_id(cls, id + 4, 1024));
      waiting.push_back(all[cls][$]);
      request_close(hn, 0);
      request_close(all[cls][$], 0);
      rounds++;
    end
    drain("out-of-order set full");
    $display("tb_evb_sched: set full: %0d places at most, %0d cycles refused, %0d rounds",
             ooo_held_max, ooo_refused, rounds);
    if (ooo_held_max != int'(NumSideEntries)) fail("set never filled");
    for (int d = 0; d < 2; d++) begin
      for (int c = 1; c < NumClasses; c += 2) begin
        sent_order[d][c] = {};
      end
    end
  endtask

  // Completion-ordered events one at a time, each to an idle and ready destination
  task automatic idle_latency(int count);
    handle_t h;
    stall_pct = 0;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, 0, dest_policy_e'(c % 3), 8192);
    end
    measure_latency = 1'b1;
    max_latency = 0;
    for (int i = 0; i < count; i++) begin
      h = request_open(class_t'($urandom), $urandom_range(512, 32));
      while (!events[h].live || cycle < events[h].open_cycle + MinCloseDelay) @(posedge clk);
      request_close(h, 0);
      while (events[h].live) @(posedge clk);
      repeat ($urandom_range(3)) @(posedge clk);
    end
    measure_latency = 1'b0;
    drain("idle latency");
    $display(
        "tb_evb_sched: longest time from close to the event taken by an idle output: %0d cycles",
        max_latency);
    if (max_latency > IdleCloseToTakeMax) begin
      fail($sformatf(
           "close to event taken in %0d cycles on an idle output, limit %0d",
           max_latency,
           IdleCloseToTakeMax
           ));
    end
  endtask

  // Backlogged events on one destination, each offered while the one before is sent
  task automatic back_to_back_events(int count);
    int queued;
    int issued;
    int first_dones;
    int first_back_to_back;
    cfg.dest_enable = 4'b0001;
    stall_pct = 0;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], PolicyModulo, 1024 << c);
    end
    issued = 0;
    first_dones = dones;
    first_back_to_back = back_to_back;
    while (issued < count) begin
      @(posedge clk);
      queued = 0;
      for (int h = 0; h < NumHandles; h++) begin
        if (events[h].live && !events[h].sent) queued++;
      end
      queued += open_requests.size();
      if (queued < 8 && free_handles.size() > 8) begin
        handle_t h;
        h = request_open(class_t'($urandom), 32 * $urandom_range(64, 16));
        request_close(h, 0);
        issued++;
      end
    end
    drain("back to back");
    $display("tb_evb_sched: %0d of %0d events found their successor already taken",
             back_to_back - first_back_to_back, dones - first_dones);
    if (back_to_back - first_back_to_back < dones - first_dones - 1) begin
      fail($sformatf(
           "only %0d of %0d events were followed without a gap",
           back_to_back - first_back_to_back,
           dones - first_dones
           ));
    end
  endtask

  // Shares of four always-busy classes on one destination
  task automatic drr_shares(int count, int quanta[NumClasses]);
    int queued[NumClasses];
    int issued;
    longint unsigned total;
    longint unsigned start_bytes[NumClasses];
    int quantum_sum;
    cfg.dest_enable = 4'b0001;
    quantum_sum = 0;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, 0, PolicyModulo, quanta[c]);
      quantum_sum += effective_quantum(quanta[c]);
    end
    issued = 0;

    // Keep every class backlogged
    while (issued < count) begin
      @(posedge clk);
      for (int c = 0; c < NumClasses; c++) begin
        queued[c] = 0;
      end
      for (int h = 0; h < NumHandles; h++) begin
        if (events[h].live && !events[h].sent) queued[events[h].open.cls]++;
      end
      foreach (open_requests[i]) queued[open_requests[i].cls]++;
      for (int c = 0; c < NumClasses; c++) begin
        if (queued[c] < 6 && free_handles.size() > 8) begin
          handle_t h;
          h = request_open(class_t'(c), 32 * $urandom_range(400, 8));
          request_close(h, 0);
          issued++;
        end
      end
      if (issued == count / 10) begin
        for (int c = 0; c < NumClasses; c++) start_bytes[c] = class_bytes[c];
      end
    end

    // Measure over the backlogged window, leaving out the start
    total = 0;
    for (int c = 0; c < NumClasses; c++) begin
      start_bytes[c] = class_bytes[c] - start_bytes[c];
      total += start_bytes[c];
    end
    for (int c = 0; c < NumClasses; c++) begin
      real share;
      real target;
      share  = real'(start_bytes[c]) / real'(total);
      target = real'(effective_quantum(quanta[c])) / real'(quantum_sum);
      $display("tb_evb_sched: class %0d quantum %0d: %0d bytes, share %0.4f, target %0.4f", c,
               quanta[c], start_bytes[c], share, target);
      if (share < target * 0.95 || share > target * 1.05) begin
        fail($sformatf("class %0d share %0.4f is not within 5%% of %0.4f", c, share, target));
      end
    end
    drain("DRR shares");
  endtask

  // A quantum of 0 acts as 1
  function automatic int effective_quantum(int quantum);
    return (quantum == 0) ? 1 : quantum;
  endfunction

  // Reset in mid-traffic, then an open in the first cycle after reset
  task automatic reset_midway();
    open_rec_t rec;
    int first_serial;
    fork
      random_traffic(num_events);
    join_none
    repeat (2000) @(posedge clk);
    disable fork;
    $display("tb_evb_sched: reset at cycle %0d with %0d opened and %0d released", cycle, opened,
             released);
    reset_dut();

    // Release the reset and open an event in the same cycle
    rst_n = 1'b1;
    rec = '{
        handle: free_handles.pop_front(),
        event_id: next_id,
        cls: 0,
        bcid: 12'h5A5,
        hint: 1,
        hint_valid: 1,
        out_of_order: 0
    };
    next_id++;
    event_bytes[rec.handle] = 256;
    open_valid = 1'b1;
    open_rec = rec;
    events[rec.handle].live = 1;
    events[rec.handle].serial = open_serial++;
    events[rec.handle].open = rec;
    events[rec.handle].open_cycle = cycle;
    events[rec.handle].want_dest = expected_dest(rec);
    events[rec.handle].closed = 0;
    events[rec.handle].sent = 0;
    events[rec.handle].done = 0;
    events[rec.handle].bytes = 256;
    clear_mon_fields(rec.handle);
    opened++;
    first_serial = events[rec.handle].serial;
    repeat (MinCloseDelay + 2) @(posedge clk);
    request_close(rec.handle, 0);
    random_traffic(num_events / 2);
    drain("after reset");
    // The handle may have been released and reused since, which the release check allows only
    // after the event was done
    if (events[rec.handle].serial == first_serial && !events[rec.handle].done) begin
      fail("event opened in the first cycle after reset was not sent");
    end
  endtask

  // Hold the scheduler in reset and forget every event, as the reset does. The reset is still
  // asserted when this returns.
  task automatic reset_dut();
    rst_n <= 1'b0;
    @(posedge clk);

    // Forget every event, as the reset does
    open_requests  = {};
    close_requests = {};
    free_handles   = {};
    for (int h = 0; h < NumHandles; h++) begin
      events[h].live = 0;
      free_handles.push_back(handle_t'(h));
    end
    for (int d = 0; d < NumDests; d++) begin
      egress_busy[d] = 0;
      egress_next_valid[d] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        last_open_serial[d][c]  = -1;
        last_close_serial[d][c] = -1;
      end
    end
    opened = 0;
    released = 0;
    sent_count = 0;
    discarded = 0;
    clear_ooo_model();
    clear_mon_model();
    clear_spy_model();
    repeat (2) @(posedge clk);
    open_valid   <= 1'b0;
    closed_valid <= '0;
    event_ready  <= '0;
    done_valid   <= '0;
    walk_done_valid <= 1'b0;
    release_walk_ready <= 1'b0;
    run_start    <= 1'b0;
    for (int d = 0; d < NumDests; d++) egress_refuse[d] = 0;
    @(negedge clk);
    if (!idle) fail("not idle in reset");
    if (spy_armed || spy_frozen) fail("spy armed or frozen in reset");
  endtask

  // Stop a run that has events waiting and releases none
  initial begin
    longint quiet_since;
    int released_before;
    quiet_since = 0;
    released_before = 0;
    forever begin
      @(posedge clk);
      if (released != released_before || released == opened) begin
        released_before = released;
        quiet_since = cycle;
      end else if (cycle - quiet_since > StuckCycles) begin
        fail($sformatf(
             "no handle released for %0d cycles, %0d opened and %0d released",
             StuckCycles,
             opened,
             released
             ));
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("events=%d", num_events)) num_events = 3000;
    if (!$value$plusargs("discard=%d", discard_pct)) discard_pct = 10;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    ahead = $test$plusargs("ahead");
    if (!$value$plusargs("ooo=%d", ooo_pct)) ooo_pct = 0;
    void'($urandom(seed));
    $display("tb_evb_sched: test %s, seed %0d, %0d events, egress takes ahead %0d", test_name,
             seed, num_events, ahead);

    cycle = 0;
    min_latency = 1000000;
    measure_latency = 1'b0;
    max_latency = 0;
    errors = 0;
    opened = 0;
    sent_count = 0;
    discarded = 0;
    released = 0;
    open_serial = 0;
    close_serial = 0;
    next_id = 32'hFFFF_FF00;
    for (int h = 0; h < NumHandles; h++) begin
      events[h].live = 0;
      free_handles.push_back(handle_t'(h));
    end
    back_to_back = 0;
    dones = 0;
    for (int d = 0; d < NumDests; d++) begin
      egress_busy[d] = 0;
      egress_next_valid[d] = 0;
      egress_hold[d] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        last_open_serial[d][c]  = -1;
        last_close_serial[d][c] = -1;
      end
    end
    foreach (class_bytes[c]) class_bytes[c] = 0;
    clear_ooo_model();
    ooo_held_max = 0;
    ooo_refused  = 0;
    foreach (policy_checked[p]) policy_checked[p] = 0;

    cfg = '0;
    cfg.mode = ModeTrigger;
    cfg.dest_enable = 4'b1111;
    for (int c = 0; c < NumClasses; c++) begin
      set_class(c, c[0], dest_policy_e'(c % 3), 8192);
    end
    run_start = 1'b0;
    release_walk_ready = 1'b0;
    walk_done_valid = 1'b0;
    walk_done = '0;
    mon_room = '0;
    clear_mon_model();
    spy_room = '0;
    spy_cap = 0;
    spy_shared = 0;
    spy_release_with = '0;
    clear_spy_model();
    for (int d = 0; d < NumDests; d++) egress_refuse[d] = 0;
    open_valid = 1'b0;
    open_rec = '0;
    closed_valid = '0;
    closed = '0;
    event_ready = '0;
    done_valid = '0;
    done = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("not idle after reset");

    case (test_name)
      "o2": directed_discard_middle();
      "reset": reset_midway();
      "drr": drr_shares(num_events, '{2048, 4096, 8192, 16384});
      "drr_zero": drr_shares(num_events, '{0, 1, 2, 4});
      "latency": idle_latency(num_events);
      "ahead": back_to_back_events(num_events);
      "ooo": begin
        out_of_order_ahead(32'h7FFF_FFF0, "out of order across the sign bit");
        out_of_order_ahead(32'hFFFF_FFF0, "out of order across the wrap");
        out_of_order_ahead(32'h0000_1000, "out of order ahead");
      end
      "ooo_timeout": out_of_order_timeout();
      "ooo_full": out_of_order_full();
      "mon_basic": mon_basic();
      "mon_count": mon_count_test();
      "mon_queue": mon_queue_full();
      "mon_charge": mon_charge_limit();
      "mon_hold": mon_hold_orders();
      "mon_drr": mon_drr_share(num_events);
      "mon_random": mon_random(num_events);
      "mon_reset": mon_reset();
      "mon_pair": mon_pair_closes(num_events);
      "mon_meet": mon_returns_meet(num_events);
      "spy_modes": spy_modes();
      "spy_miss": spy_miss_room();
      "spy_release": spy_release_orders();
      "spy_copy": spy_with_copy();
      "spy_pulses": spy_pulses();
      "spy_reset": spy_reset();
      "spy_random": spy_random(num_events);
      `include "tb_evb_sched_quantum.svh"
      "policies": begin
        // Each policy in trigger mode, then hint falling back in data mode
        cfg.dest_enable = 4'b1011;
        set_class(0, 0, PolicyHint, 8192);
        set_class(1, 0, PolicyModulo, 8192);
        set_class(2, 0, PolicyLeastLoaded, 8192);
        set_class(3, 1, PolicyModulo, 8192);
        random_traffic(num_events / 2);
        drain("trigger mode");
        cfg.mode = ModeData;
        cfg.dest_enable = 4'b0110;
        set_class(0, 1, PolicyHint, 8192);
        set_class(1, 0, PolicyHint, 8192);
        random_traffic(num_events / 4);
        drain("data mode");
        cfg.dest_enable = 4'b0000;
        random_traffic(num_events / 4);
        drain("empty destination mask");
        $display("tb_evb_sched: dispatches checked per policy: hint %0d, modulo %0d, least %0d",
                 policy_checked[0], policy_checked[1], policy_checked[2]);
        if (policy_checked[0] == 0 || policy_checked[1] == 0 || policy_checked[2] == 0) begin
          fail("a policy was never exercised");
        end
      end
      default: begin
        // Mixed orders and policies with discards and stalls
        random_traffic(num_events);
        drain("random");
      end
    endcase

    $display("tb_evb_sched: %0d opened, %0d sent, %0d discarded, %0d released, errors %0d", opened,
             sent_count, discarded, released, errors);
    $display("tb_evb_sched: out of order: %0d opened, %0d places at most", ooo_opened.sum(),
             ooo_held_max);
    if (ooo_pct > 0 && ooo_opened.sum() == 0) fail("no out-of-order open was made");
    report_mon();
    report_spy();
    $display("tb_evb_sched: shortest time from close to the event taken by its output: %0d cycles",
             min_latency);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
