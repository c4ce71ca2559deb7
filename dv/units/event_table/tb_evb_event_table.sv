// Event table unit testbench

`timescale 1ns / 1ps

module tb_evb_event_table;
  import evb_pkg::*;

  localparam int P = NumPorts;
  localparam int H = NumHandles;
  localparam int S = NumSets;
  localparam int E = NumCamEntries;
  localparam int C = NumClasses;
  // Handles return one per cycle, each at most this many cycles after its last condition
  // unless earlier returns take the cycles
  localparam int ReturnBound = 6;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  cfg_t cfg;
  logic run_start;
  logic hdr_valid;
  hdr_req_t hdr;
  logic hdr_ready;
  logic rsp_valid;
  hdr_rsp_t rsp;
  logic trig_valid;
  trig_word_t trig;
  logic trig_ready;
  wake_count_t accept_count;
  logic [C-1:0] admit_ok;
  logic [C-1:0] admit_wait;
  logic hold_valid;
  class_t hold_cls;
  logic share_return_valid;
  class_t share_return_cls;
  frag_cells_t share_return_cells;
  logic [NumCommitSlots-1:0] unseen_return_valid;
  class_t [NumCommitSlots-1:0] unseen_return_cls;
  cell_count_t [NumCommitSlots-1:0] unseen_return_cells;
  logic release_pulse;
  wake_count_t release_count;
  side_count_t [C-1:0] out_of_order_freed;
  port_mask_t close_valid;
  frag_close_t [P-1:0] close;
  evb_ingress_pkg::desc_pending_t [P-1:0] desc_pending;
  bit pending_hold;
  logic open_valid;
  open_rec_t open_rec;
  logic [H-1:0] complete;
  logic [NumCommitSlots-1:0] commit_valid;
  commit_t [NumCommitSlots-1:0] commit;
  logic [NumCommitSlots-1:0] closed_valid;
  close_rec_t [NumCommitSlots-1:0] closed;
  logic sched_release_valid;
  handle_t sched_release_handle;
  logic walk_valid;
  walk_job_t walk;
  logic walk_ready;
  logic walk_done_valid;
  handle_t walk_done_handle;
  logic [NumErrorSlots-1:0] err_valid;
  error_rec_t [NumErrorSlots-1:0] err;
  handle_count_t free_handles;
  logic accepts_idle;
  cam_count_t cam_used;
  table_stat_t stat;

  evb_event_table dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .run_start_i           (run_start),
      .hdr_valid_i           (hdr_valid),
      .hdr_i                 (hdr),
      .hdr_ready_o           (hdr_ready),
      .rsp_valid_o           (rsp_valid),
      .rsp_o                 (rsp),
      .trig_valid_i          (trig_valid),
      .trig_i                (trig),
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
      .release_o             (release_pulse),
      .release_count_i       (release_count),
      .out_of_order_freed_i  (out_of_order_freed),
      .close_valid_i         (close_valid),
      .close_i               (close),
      .desc_pending_i        (desc_pending),
      .open_valid_o          (open_valid),
      .open_o                (open_rec),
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
      .walk_done_valid_i     (walk_done_valid),
      .walk_done_handle_i    (walk_done_handle),
      .err_valid_o           (err_valid),
      .err_o                 (err),
      .free_handles_o        (free_handles),
      .cam_used_o            (cam_used),
      .stat_o                (stat)
  );

  // Test control
  string test_name;
  int unsigned rng_state = 1;
  int errors = 0;
  logic [C-1:0] admit_next = '1;
  logic [C-1:0] admit_wait_next = '0;
  logic [C-1:0] admit_at[int];
  bit auto_commit = 1'b1;
  bit auto_sched = 1'b1;
  bit auto_close = 1'b1;
  bit auto_resend = 1'b1;
  int sched_delay_max = 16;
  int timeout_cycles = 0;
  int close_delay_max = 24;
  int resend_limit = 100;
  int accept_stuck = 0;

  function automatic int unsigned rand_next();
    rng_state = rng_state * 32'd1103515245 + 32'd12345;
    return rng_state >> 8;
  endfunction

  // Draw fragment errors from a separate sequence, apart from the stimulus draws
  int unsigned error_rng_state = 1;
  int close_error_pct = 12;

  function automatic bit error_draw();
    error_rng_state = error_rng_state * 32'd1664525 + 32'd1013904223;
    return (error_rng_state >> 16) % 100 < close_error_pct;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand_next() % unsigned'(high - low + 1));
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // Reference model of the table, one operation at a time
  typedef struct {
    bit used;
    bit closed;
    bit retired;
    int cls;
    event_id_t id;
    bcid_t bcid;
    port_mask_t seen;
    port_mask_t done;
    port_mask_t received;
    bit truncated;
    bit mismatch;
    bit fragment_error;
    bit in_cam;
    int set;
    bit timed_out;
    bit discard;
    bit sched_released;
    bit walk_issued;
    bit walk_done;
    int ready_cycle;
    int join_cycle;
    int grants;
    int opened_at;
  } model_handle_t;

  typedef struct {
    longint key;
    int cls;
    close_reason_e reason;
    bit certain;
    longint moved;
    int forget_after;
    bit opened;
  } tomb_t;

  typedef struct {
    bit valid;
    event_id_t id;
  } model_reg_t;

  model_handle_t mh[H];
  int opens_of[H];
  int open_events[longint];
  tomb_t tombs[S][$];
  int open_ways[S];
  int free_ways[S];
  int tomb_count[S];
  int cam_count;
  int cam_class[C];
  model_reg_t watermark[C];
  model_reg_t newest_open[C];
  model_reg_t newest_accepted[C];
  model_reg_t newest_processed;
  model_reg_t newest_seen;
  int opens_since_start;

  // Jump candidate
  typedef struct {
    bit valid;
    event_id_t id;
    int port;
  } id_mark_t;

  typedef enum {
    WindowJudged,
    WindowConfirms,
    WindowOut,
    WindowWaits
  } window_verdict_e;

  // One register holds the jump candidate and the header waiting for agreement
  id_mark_t jump_candidate;

  // Expected accept count, counting every cause apart, and the causes of this cycle
  int wake_total;
  int wake_causes;
  bit accept_now;

  // Give the first data-driven header of a run wait_expired, so that tests of other rules
  // start without the agreement wait
  bit first_expired = 1'b1;
  bit expire_pending = 1'b1;

  // Out-of-order places, as the lane counts them
  typedef struct {
    int at;
    int cls;
  } place_free_t;

  int places_free;
  int places_held[C];
  place_free_t places_returning[$];
  bit out_of_order_handle[H];
  logic [C-1:0] admit_history[int];
  logic [C-1:0] admit_wait_history[int];

  // Return slots of the handle pool, one per cycle, in any order
  int return_joins[int];
  int return_waiting;
  int return_count;
  int return_step_cycle = -1;
  int return_count_at[int];
  int return_drained_at[int];
  int returns_reused;

  // Expected totals
  int exp_opened[C], got_opened[C];
  int exp_late[C], got_late[C];
  int exp_late_either[C];
  int late_either;
  int exp_orphan[C], got_orphan[C];
  int exp_duplicate[C], got_duplicate[C];
  int exp_refused[C], got_refused[C];
  int exp_accepts[C], got_accepts[C];
  int exp_out_of_order[C], got_out_of_order[C];
  int exp_out_of_order_full[C], got_out_of_order_full[C];
  int exp_rejected[C], got_rejected[C];
  int exp_timed_out[C], got_timed_out[C];
  int exp_hold[C], got_hold[C];
  int exp_share_return[C], got_share_return[C];
  int exp_unseen[C], got_unseen[C];
  int exp_out_of_window[C], got_out_of_window[C];
  int exp_granted[C];
  string exp_errors[$];
  string got_errors[$];

  // Key open events and tombstones by event ID alone
  function automatic longint key_of(event_id_t id);
    return longint'(id);
  endfunction

  function automatic bit newer(event_id_t a, event_id_t b);
    event_id_t d;
    d = a - b;
    return d != 0 && d < 32'h8000_0000;
  endfunction

  function automatic int popcount(port_mask_t mask);
    int n = 0;
    for (int p = 0; p < P; p++) n += mask[p];
    return n;
  endfunction

  function automatic string err_string(error_rec_t rec);
    return $sformatf(
        "kind=%0d cls=%0d port=%0d missing=%h received=%h id=%h bcid=%h",
        rec.kind,
        rec.cls,
        rec.port,
        rec.missing,
        rec.received,
        rec.event_id,
        rec.bcid
    );
  endfunction

  // Registers more than a quarter of the range older than the newest ID seen are cleared
  function automatic void clear_stale(ref model_reg_t r, input model_reg_t newest);
    event_id_t d;
    d = newest.id - r.id;
    if (r.valid && newest.valid && d > 32'h4000_0000 && d < 32'h8000_0000) r.valid = 1'b0;
  endfunction

  function automatic void see_id(event_id_t id, int at);
    if (!newest_seen.valid || newer(id, newest_seen.id)) begin
      if (newest_seen.valid) move_tombs(longint'(event_id_t'(id - newest_seen.id)), at);
      newest_seen = '{valid: 1'b1, id: id};
    end
    // A candidate the newest ID has reached can confirm nothing
    if (jump_candidate.valid && !newer(jump_candidate.id, newest_seen.id)) begin
      jump_candidate.valid = 1'b0;
    end
    for (int c = 0; c < C; c++) begin
      clear_stale(watermark[c], newest_seen);
      clear_stale(newest_open[c], newest_seen);
      clear_stale(newest_accepted[c], newest_seen);
    end
    clear_stale(newest_processed, newest_seen);
  endfunction

  function automatic bit within_window(event_id_t a, event_id_t b);
    return event_id_t'(a - b) <= event_id_t'(cfg.id_window) ||
        event_id_t'(b - a) <= event_id_t'(cfg.id_window);
  endfunction

  // A header confirms the candidate from another port within the window, or from the
  // candidate's own port for a class with exactly one expected port, newer by 1 to the window
  function automatic bit confirms(hdr_req_t req);
    event_id_t ahead;
    if (!jump_candidate.valid) return 1'b0;
    if (int'(req.port) != jump_candidate.port) begin
      return within_window(req.event_id, jump_candidate.id);
    end
    ahead = req.event_id - jump_candidate.id;
    return popcount(cfg.cls[req.cls].expected_enabled) == 1 && ahead != 0 &&
        ahead <= event_id_t'(cfg.id_window);
  endfunction

  // Window rule for a data-driven header that misses the open and remembered events
  function automatic window_verdict_e window_verdict(hdr_req_t req);
    event_id_t ahead;
    if (!newest_seen.valid) begin
      if (req.wait_expired) return WindowJudged;
      if (confirms(req)) return WindowConfirms;
      return WindowWaits;
    end
    ahead = req.event_id - newest_seen.id;
    if (!newer(req.event_id, newest_seen.id) || ahead <= event_id_t'(cfg.id_window)) begin
      return WindowJudged;
    end
    if (ahead <= 32'h4000_0000 && confirms(req)) return WindowConfirms;
    return WindowOut;
  endfunction

  // Places returned by the scheduler before the decide cycle
  function automatic void return_places(int at);
    while (places_returning.size() > 0 && places_returning[0].at < at) begin
      places_free++;
      places_held[places_returning[0].cls]--;
      void'(places_returning.pop_front());
    end
  endfunction

  // A class may take a place while the free ones outnumber the lossless classes holding none
  function automatic bit place_available(int c);
    int reserve;
    reserve = 0;
    for (int d = 0; d < C; d++) begin
      if (d != c && enabled_lossless(d) && places_held[d] == 0) reserve++;
    end
    return places_free > reserve;
  endfunction

  // The same, counting the places returned before a later cycle, without taking them
  function automatic bit place_available_at(int c, int at);
    int free;
    int held[C];
    int reserve;
    free = places_free;
    held = places_held;
    foreach (places_returning[i]) begin
      if (places_returning[i].at < at) begin
        free++;
        held[places_returning[i].cls]--;
      end
    end
    reserve = 0;
    for (int d = 0; d < C; d++) begin
      if (d != c && enabled_lossless(d) && held[d] == 0) reserve++;
    end
    return free > reserve;
  endfunction

  function automatic bit out_of_order(int c, event_id_t id);
    return cfg.mode == ModeData && cfg.cls[c].id_ordered && newest_open[c].valid &&
        newer(newest_open[c].id, id);
  endfunction

  function automatic void advance(ref model_reg_t r, input event_id_t id);
    if (!r.valid || newer(id, r.id)) begin
      r.valid = 1'b1;
      r.id = id;
    end
  endfunction

  function automatic bit enabled_lossless(int c);
    return cfg.cls[c].lossless && cfg.cls[c].expected_enabled != '0;
  endfunction

  function automatic bit releasable(int h, int at);
    return mh[h].used && mh[h].ready_cycle >= 0 && mh[h].ready_cycle <= at;
  endfunction

  // Take the return slot of one cycle for the longest waiting handle
  // Counts are all the pool promises, so the model need not know which handle returns.
  function automatic void step_returns(int at);
    if (at <= return_step_cycle) return;
    return_step_cycle = at;
    if (return_joins.exists(at)) begin
      return_waiting += return_joins[at];
      return_joins.delete(at);
    end
    if (return_waiting > 0) begin
      return_waiting--;
      return_count++;
    end
    return_count_at[at] = return_count;
    if (return_waiting == 0) return_drained_at[at] = at;
    else if (return_drained_at.exists(at - 1)) return_drained_at[at] = return_drained_at[at-1];
    else return_drained_at[at] = -1;
  endfunction

  function automatic int returns_by(int at);
    if (at >= return_step_cycle) return return_count;
    if (return_count_at.exists(at)) return return_count_at[at];
    return 0;
  endfunction

  // A handle has surely returned once no handle has waited since it joined
  function automatic bit surely_returned(int h, int at);
    int drained;
    if (!mh[h].used || mh[h].ready_cycle < 0) return 1'b0;
    if (at >= return_step_cycle) at = return_step_cycle;
    drained = return_drained_at.exists(at) ? return_drained_at[at] : -1;
    return drained >= mh[h].join_cycle;
  endfunction

  // Handles free at the decide cycle, counting recent releases as either
  function automatic void handle_counts(int at, output int free_min, output int free_max,
                                        output int use_min[C], output int use_max[C]);
    int returned;
    free_min = 0;
    free_max = 0;
    for (int c = 0; c < C; c++) begin
      use_min[c] = 0;
      use_max[c] = 0;
    end
    for (int h = 0; h < H; h++) begin
      if (!mh[h].used) begin
        free_min++;
        free_max++;
      end else begin
        if (!surely_returned(h, at)) use_max[mh[h].cls]++;
        if (releasable(h, at)) free_max++;
        else use_min[mh[h].cls]++;
      end
    end
    returned = returns_by(at) - returns_reused;
    if (returned > 0) free_min += returned;
  endfunction

  // Admission holds class c off without a shortage in the decide cycle
  function automatic bit admit_waiting(int c, int at);
    return admit_wait_history.exists(at) ? admit_wait_history[at][c] : 1'b0;
  endfunction

  function automatic void admissible(int c, int set, int at, output bit low, output bit high);
    int free_min, free_max;
    int use_min[C], use_max[C];
    int reserve_low, reserve_high, cam_reserve;
    bit admit, way, cam;
    handle_counts(at, free_min, free_max, use_min, use_max);
    reserve_low  = 0;
    reserve_high = 0;
    cam_reserve  = 0;
    for (int d = 0; d < C; d++) begin
      if (d != c && enabled_lossless(d)) begin
        if (use_max[d] == 0) reserve_low++;
        if (use_min[d] == 0) reserve_high++;
        if (cam_class[d] == 0) cam_reserve++;
      end
    end
    admit = admit_history.exists(at) ? admit_history[at][c] : 1'b0;
    admit = admit && !cfg.invalid;
    way   = free_ways[set] > 0 || tomb_count[set] > 0;
    cam   = (E - cam_count) > cam_reserve;
    high  = admit && (free_max > reserve_low) && (way || cam);
    low   = admit && (free_min > reserve_high) && (way || cam);
  endfunction

  // How far the newest ID is past a tombstone written now
  function automatic longint moved_at_write(event_id_t id);
    if (!newest_seen.valid || newer(id, newest_seen.id)) return 0;
    return longint'(event_id_t'(newest_seen.id - id));
  endfunction

  // A tombstone that the newest ID has moved more than 2^30 past may be forgotten
  function automatic bit tomb_limbo(tomb_t tomb);
    return tomb.moved > longint'(32'h4000_0000);
  endfunction

  // Whether a header or accept surely meets a tombstone
  // The sets are not specified, so a remembered event is kept for sure only while fewer
  // than four other events have opened since the last reset or run start.
  function automatic bit tomb_sure(tomb_t tomb);
    return tomb.certain && !tomb_limbo(tomb) && opens_since_start - int'(tomb.opened) < NumWays;
  endfunction

  // Remove a tombstone entry and free its way if it surely held one
  function automatic void drop_tomb_entry(int set, int i);
    bit certain;
    certain = tombs[set][i].certain;
    tombs[set].delete(i);
    if (certain) begin
      tomb_count[set]--;
      free_ways[set]++;
    end else if (tomb_count[set] > tombs[set].size()) begin
      free_ways[set] += tomb_count[set] - tombs[set].size();
      tomb_count[set] = tombs[set].size();
    end
  endfunction

  // Forget the entries of an ID that the lookup no longer holds
  function automatic void forget_tombs(int set, event_id_t id);
    for (int i = tombs[set].size() - 1; i >= 0; i--) begin
      if (tombs[set][i].key == key_of(id)) drop_tomb_entry(set, i);
    end
  endfunction

  // Move the tombstones with the newest ID
  // A tombstone the newest ID has passed by 2^31 is forgotten within 2 cycles.
  function automatic void move_tombs(longint step, int at);
    for (int set = 0; set < S; set++) begin
      for (int i = 0; i < tombs[set].size(); i++) begin
        tombs[set][i].moved += step;
        if (tombs[set][i].moved >= longint'(32'h8000_0000) && tombs[set][i].forget_after < 0) begin
          tombs[set][i].forget_after = at + 2;
        end
      end
    end
  endfunction

  // Forget the tombstones whose time is up before a decide cycle
  function automatic void purge_tombs(int at);
    for (int set = 0; set < S; set++) begin
      for (int i = tombs[set].size() - 1; i >= 0; i--) begin
        if (tombs[set][i].forget_after >= 0 && at > tombs[set][i].forget_after) begin
          drop_tomb_entry(set, i);
        end
      end
    end
  endfunction

  // Place an event in its set or the CAM
  function automatic void place(int h, int set);
    forget_tombs(set, mh[h].id);
    if (free_ways[set] > 0) begin
      free_ways[set]--;
      open_ways[set]++;
      mh[h].in_cam = 1'b0;
    end else if (tomb_count[set] > 0) begin
      tomb_count[set]--;
      open_ways[set]++;
      for (int i = 0; i < tombs[set].size(); i++) tombs[set][i].certain = 1'b0;
      mh[h].in_cam = 1'b0;
    end else begin
      cam_count++;
      cam_class[mh[h].cls]++;
      mh[h].in_cam = 1'b1;
    end
  endfunction

  function automatic void tomb_drop(int c, event_id_t id);
    int set;
    set = int'(id % S);
    forget_tombs(set, id);
    if (free_ways[set] > 0) begin
      free_ways[set]--;
    end else if (tomb_count[set] > 0) begin
      tomb_count[set]--;
      for (int i = 0; i < tombs[set].size(); i++) tombs[set][i].certain = 1'b0;
    end else begin
      return;
    end
    tomb_count[set]++;
    tombs[set].push_back('{key: key_of(id), cls: c, reason: CloseDropped, certain: 1'b1,
                           moved: moved_at_write(id), forget_after: -1, opened: 1'b0});
  endfunction

  function automatic void open_handle(int h, int c, event_id_t id, bcid_t bcid, int at);
    if (mh[h].used && !releasable(h, at)) begin
      fail($sformatf("handle %0d reopened before its release conditions held", h));
    end
    if (mh[h].used) returns_reused++;
    opens_of[h]++;
    mh[h] = '{
        used: 1'b1,
        closed: 1'b0,
        retired: 1'b0,
        cls: c,
        id: id,
        bcid: bcid,
        seen: '0,
        done: '0,
        received: '0,
        truncated: 1'b0,
        mismatch: 1'b0,
        fragment_error: 1'b0,
        in_cam: 1'b0,
        set: int'(id % S),
        timed_out: 1'b0,
        discard: 1'b0,
        sched_released: 1'b0,
        walk_issued: 1'b0,
        walk_done: 1'b0,
        ready_cycle: -1,
        join_cycle: -1,
        grants: 0,
        opened_at: at
    };
    place(h, mh[h].set);
    open_events[key_of(id)] = h;
    exp_opened[c]++;
    opens_since_start++;
    exp_hold[c]++;
  endfunction

  // Expected open record, checked against the open output of the same cycle
  function automatic void check_open(int h, int c, event_id_t id, bcid_t bcid, logic hint_valid,
                                     dest_t hint, logic late_open = 1'b0);
    if (!open_valid) begin
      fail($sformatf("open of id %h missing", id));
      return;
    end
    if (open_rec.handle != handle_t'(h) || open_rec.event_id != id || open_rec.cls != class_t'(c)
        || open_rec.bcid != bcid || open_rec.hint_valid != hint_valid ||
        (hint_valid && open_rec.hint != hint) || open_rec.out_of_order != late_open) begin
      fail($sformatf("open record mismatch for id %h", id));
    end
  endfunction

  // Header in flight
  typedef struct {
    hdr_req_t req;
    int sent;
    int first_sent;
    int not_before;
  } pending_hdr_t;

  pending_hdr_t header_queue[$];
  pending_hdr_t inflight[$];
  trig_word_t trig_queue[$];
  trig_word_t trig_sent[$];
  hdr_rsp_t last_rsp[P];
  int last_rsp_cycle[P];
  int last_sent_cycle[P];
  int last_accept_decide = -1;
  int responses = 0;
  int first_rsp_cycle = -1;
  int last_any_rsp_cycle = -1;

  typedef struct {
    hdr_req_t req;
    hdr_rsp_t rsp;
    int first_sent;
    int at;
    int stuck;
  } retry_t;
  retry_t retries[$];

  typedef struct {
    int due;
    int port;
    handle_t handle;
    class_t cls;
    bit error;
  } close_job_t;
  close_job_t close_jobs[$];

  typedef struct {
    int due;
    handle_t handle;
    bit timed_out;
  } commit_job_t;
  commit_job_t commit_jobs[$];

  typedef struct {
    int due;
    handle_t handle;
  } release_job_t;
  release_job_t sched_jobs[$];
  release_job_t walk_jobs [$];

  typedef struct {
    int due;
    close_rec_t rec;
  } expected_close_t;
  expected_close_t expected_closes[$];

  // Close records as seen, for the directed checks
  close_rec_t last_closed[H];
  int close_records = 0;
  int error_close_records = 0;

  bit committed[H];
  int commit_cycle_of[H];
  bit walk_taken = 1'b0;
  walk_job_t walk_taken_job;
  port_mask_t driven_close_valid;
  frag_close_t [P-1:0] driven_close;
  logic [NumCommitSlots-1:0] driven_commit_valid;
  commit_t [NumCommitSlots-1:0] driven_commit;
  logic driven_sched_valid;
  handle_t driven_sched_handle;
  logic driven_walk_done_valid;
  handle_t driven_walk_done_handle;
  int retire_due[$];
  handle_t retire_handle[$];

  // CAM entries retired in the cycle before the decide of a header
  int cam_retired_cycle[longint];
  int cam_retired_handle[longint];

  // Count one update of the accept count caused by a header
  function automatic void count_header_wake();
    wake_total++;
    wake_causes++;
  endfunction

  // A judged data-driven header moves the newest ID and may set it
  function automatic void header_moves(event_id_t id, int at);
    if (cfg.mode != ModeData) return;
    if (!newest_seen.valid) count_header_wake();
    see_id(id, at);
  endfunction

  // Header decision of the model
  // A CAM entry retired in the decide cycle is still found by the compare a cycle before,
  // so the header sees the closed event.
  task automatic model_header(pending_hdr_t item, hdr_rsp_t got, int at);
    longint key;
    bit restore;
    key = key_of(item.req.event_id);
    restore = !open_events.exists(key) && cam_retired_cycle.exists(key) &&
        cam_retired_cycle[key] == at;
    if (restore) open_events[key] = cam_retired_handle[key];
    model_header_decide(item, got, at);
    if (restore) open_events.delete(key);
  endtask

  task automatic model_header_decide(pending_hdr_t item, hdr_rsp_t got, int at);
    hdr_req_t req;
    int c;
    int h;
    int set;
    int needed;
    int share;
    int grant;
    bit truncated;
    bit tomb_certain;
    bit tomb_possible;
    close_reason_e tomb_reason;
    int tomb_cls;
    bit low, high;
    bit ok;
    bit late_open;
    string what;
    req = item.req;
    c   = req.cls;
    set = int'(req.event_id % S);
    purge_tombs(at);
    return_places(at);

    tomb_certain  = 1'b0;
    tomb_possible = 1'b0;
    tomb_reason   = CloseCompleted;
    tomb_cls      = c;
    for (int i = 0; i < tombs[set].size(); i++) begin
      if (tombs[set][i].key == key_of(req.event_id)) begin
        tomb_possible = 1'b1;
        tomb_certain  = tomb_sure(tombs[set][i]);
        tomb_reason   = tombs[set][i].reason;
        tomb_cls      = tombs[set][i].cls;
      end
    end

    // Take a tombstone whose class refuses the port as replaced unless the answer says otherwise
    if (tomb_possible && !tomb_certain && !cfg.cls[tomb_cls].expected_enabled[req.port] &&
        !(got.disp == DispDrop && got.reason == DropDisabled)) begin
      tomb_possible = 1'b0;
    end

    // Judge by the class of the event the header hits, whatever its class field
    if (open_events.exists(key_of(req.event_id))) begin
      c = mh[open_events[key_of(req.event_id)]].cls;
    end else if (tomb_possible) begin
      c = tomb_cls;
    end
    needed = (int'(req.length) + 15) / 16;
    share = cfg.cls[c].frag_max_cells;
    grant = needed > share ? share : needed;
    truncated = needed > share;
    what = $sformatf("header port %0d id %h cls %0d", req.port, req.event_id, req.cls);

    if (got.port != req.port) fail({what, ": response for another port"});

    if (!cfg.cls[c].expected_enabled[req.port]) begin
      ok = got.disp == DispDrop && got.reason == DropDisabled;
      if (!ok) fail({what, ": expected drop disabled"});
      return;
    end

    if (open_events.exists(key_of(req.event_id))) begin
      h = open_events[key_of(req.event_id)];
      header_moves(req.event_id, at);
      if (mh[h].closed) begin
        if (!(got.disp == DispDrop && got.reason == DropLate)) fail({what, ": expected late"});
        else exp_late[c]++;
      end else if (mh[h].seen[req.port]) begin
        if (!(got.disp == DispDrop && got.reason == DropDuplicate)) begin
          fail({what, ": expected duplicate"});
        end else exp_duplicate[c]++;
      end else begin
        if (!(got.disp == DispAccept && got.handle == handle_t'(h) && got.grant == grant &&
              got.truncated == truncated && got.bcid_mismatch == (req.bcid != mh[h].bcid))) begin
          fail($sformatf(
               "%s: expected join of handle %0d grant %0d, got disp %0d handle %0d grant %0d",
               what,
               h,
               grant,
               got.disp,
               got.handle,
               got.grant
               ));
        end
        mh[h].seen[req.port] = 1'b1;
        mh[h].truncated |= truncated;
        mh[h].mismatch |= req.bcid != mh[h].bcid;
        mh[h].grants += grant;
        exp_granted[c] += grant;
        exp_share_return[c] += share - grant;
      end
      return;
    end

    // A tombstone that may have been replaced allows the miss outcome as well
    if (tomb_possible) begin
      drop_reason_e reason;
      reason = tomb_reason == CloseDropped ? DropRefused : DropLate;
      if (got.disp == DispDrop && got.reason == reason) begin
        header_moves(req.event_id, at);
        if (reason == DropLate && !tomb_certain && tomb_cls != req.cls) begin
          exp_late_either[tomb_cls]++;
          exp_late_either[req.cls]++;
          late_either++;
        end else if (reason == DropLate) begin
          exp_late[c]++;
        end
        return;
      end
      if (tomb_certain) begin
        fail({what, $sformatf(": expected drop reason %0d by tombstone", reason)});
        return;
      end

      // Take the tombstone as replaced or forgotten from here on
      forget_tombs(set, req.event_id);
      c = req.cls;
      share = cfg.cls[c].frag_max_cells;
      grant = needed > share ? share : needed;
      truncated = needed > share;
      if (!cfg.cls[c].expected_enabled[req.port]) begin
        if (!(got.disp == DispDrop && got.reason == DropDisabled))
          fail({what, ": expected drop disabled"});
        return;
      end
    end

    // Window and agreement, data-driven only
    if (cfg.mode == ModeData) begin
      window_verdict_e verdict;
      verdict = window_verdict(req);

      case (verdict)
        WindowWaits: begin
          int low;
          if (!(got.disp == DispRetry && got.reason == DropNone && got.wake_on_accept)) begin
            fail($sformatf("%s: expected retry to wait for agreement, got disp %0d reason %0d",
                           what, got.disp, got.reason));
            return;
          end
          if (!jump_candidate.valid || jump_candidate.port != int'(req.port) ||
              jump_candidate.id != req.event_id) begin
            count_header_wake();
          end
          jump_candidate = '{valid: 1'b1, id: req.event_id, port: int'(req.port)};
          low = wake_total;
          if (!(got.wake_count == wake_count_t'(low) ||
                (accept_now && got.wake_count == wake_count_t'(low + 1)))) begin
            fail($sformatf("%s: wake count %0d, expected %0d", what, got.wake_count, low));
          end
          return;
        end
        WindowOut: begin
          if (!(got.disp == DispDrop && got.reason == DropOutOfWindow)) begin
            fail($sformatf("%s: expected out of window, got disp %0d reason %0d", what, got.disp,
                           got.reason));
          end
          exp_out_of_window[req.cls]++;
          exp_errors.push_back(err_string(
                               '{
                                   kind: ErrOutOfWindow,
                                   cls: req.cls,
                                   port: req.port,
                                   missing: '0,
                                   received: '0,
                                   event_id: req.event_id,
                                   bcid: req.bcid
                               }
                               ));
          jump_candidate = '{valid: 1'b1, id: req.event_id, port: int'(req.port)};
          return;
        end
        WindowConfirms: begin
          jump_candidate.valid = 1'b0;
          header_moves(req.event_id, at);
        end
        default: header_moves(req.event_id, at);
      endcase
    end

    // Late when the watermark is the same ID or newer, so not at exactly half the range
    if (watermark[c].valid &&
        (req.event_id == watermark[c].id || newer(watermark[c].id, req.event_id))) begin
      if (!(got.disp == DispDrop && got.reason == DropLate))
        fail({what, ": expected late by watermark"});
      else exp_late[c]++;
      return;
    end

    if (cfg.mode == ModeTrigger) begin
      if ((!newest_processed.valid || newer(
              req.event_id, newest_processed.id
          )) && !req.wait_expired) begin
        if (!(got.disp == DispRetry && got.wake_on_accept &&
              got.wake_count == wake_count_t'(wake_total))) begin
          fail({what, ": expected retry on accept"});
        end
      end else begin
        if (!(got.disp == DispDrop && got.reason == DropOrphan)) fail({what, ": expected orphan"});
        exp_orphan[c]++;
        exp_errors.push_back(err_string(
                             '{
                                 kind: ErrOrphan,
                                 cls: class_t'(c),
                                 port: req.port,
                                 missing: '0,
                                 received: '0,
                                 event_id: req.event_id,
                                 bcid: req.bcid
                             }
                             ));
      end
      return;
    end

    // More than a quarter of the range older than the newest opened ID is late
    if (newest_open[c].valid && newer(newest_open[c].id, req.event_id) &&
        event_id_t'(newest_open[c].id - req.event_id) > 32'h4000_0000) begin
      if (!(got.disp == DispDrop && got.reason == DropLate))
        fail({what, ": expected late by span"});
      else exp_late[c]++;
      return;
    end

    // An older ID of an ID-ordered class opens out of order while a place is free
    late_open = out_of_order(c, req.event_id);
    admissible(c, set, at, low, high);
    if (late_open && !place_available(c)) begin
      low  = 1'b0;
      high = 1'b0;
      exp_out_of_order_full[c]++;
    end
    if (got.disp == DispAccept) begin
      if (!high) fail({what, ": opened while not admissible"});
      if (late_open) begin
        places_free--;
        places_held[c]++;
        exp_out_of_order[c]++;
      end
      if (got.grant != grant || got.truncated != truncated || got.bcid_mismatch) begin
        fail({what, ": open grant mismatch"});
      end
      h = got.handle;
      open_handle(h, c, req.event_id, req.bcid, at);
      mh[h].seen[req.port] = 1'b1;
      mh[h].truncated = truncated;
      mh[h].grants = grant;
      exp_granted[c] += grant;
      exp_share_return[c] += share - grant;
      advance(newest_open[c], req.event_id);
      out_of_order_handle[h] = late_open;
      check_open(h, c, req.event_id, req.bcid, 1'b0, '0, late_open);
    end else if (got.disp == DispRetry && (cfg.cls[c].lossless || admit_waiting(c, at))) begin
      if (low) fail({what, ": retried while admissible"});
      if (got.wake_on_accept) fail({what, ": retry should wake on release"});
    end else if (got.disp == DispDrop && got.reason == DropRefused && !cfg.cls[c].lossless) begin
      if (low) fail({what, ": dropped while admissible"});
      if (admit_waiting(c, at)) fail({what, ": lossy event refused while admission waits"});
      exp_refused[c]++;
      tomb_drop(c, req.event_id);
      advance(watermark[c], req.event_id);
    end else begin
      fail($sformatf("%s: unexpected response disp %0d reason %0d", what, got.disp, got.reason));
    end
  endtask

  // Accept decision of the model
  task automatic model_accept(trig_word_t word, int at);
    int c;
    int set;
    bit low, high;
    bit hit;
    string what;
    c = word.cls;
    set = int'(word.event_id % S);
    what = $sformatf("accept id %h cls %0d", word.event_id, c);
    purge_tombs(at);
    wake_total++;
    wake_causes++;
    if (cfg.mode == ModeTrigger) begin
      if (!newest_seen.valid) begin
        wake_total++;
        wake_causes++;
      end
      see_id(word.event_id, at);
    end
    exp_accepts[c]++;
    if (cfg.mode == ModeData) begin
      return;
    end
    hit = open_events.exists(key_of(word.event_id));
    for (int i = 0; i < tombs[set].size(); i++) begin
      if (tombs[set][i].key == key_of(word.event_id)) begin
        // A tombstone that may have been replaced or forgotten allows the rejection as well
        if (tomb_sure(tombs[set][i]) || stat.accept_rejected) begin
          hit = 1'b1;
        end
      end
    end
    if (hit || (newest_accepted[c].valid && !newer(word.event_id, newest_accepted[c].id))) begin
      exp_rejected[c]++;
      exp_errors.push_back(err_string(
                           '{
                               kind: ErrAcceptRejected,
                               cls: class_t'(c),
                               port: '0,
                               missing: '0,
                               received: '0,
                               event_id: word.event_id,
                               bcid: word.bcid
                           }
                           ));
      if (open_valid) fail({what, ": rejected accept opened"});
    end else begin
      admissible(c, set, at, low, high);
      if (open_valid) begin
        if (!high) fail({what, ": opened while not admissible"});
        open_handle(open_rec.handle, c, word.event_id, word.bcid, at);
        out_of_order_handle[open_rec.handle] = 1'b0;
        check_open(open_rec.handle, c, word.event_id, word.bcid, word.hint_valid, word.hint);
        advance(newest_accepted[c], word.event_id);
      end else if (!cfg.cls[c].lossless) begin
        if (low) fail({what, ": dropped while admissible"});
        if (admit_waiting(c, at)) fail({what, ": lossy accept refused while admission waits"});
        exp_refused[c]++;
        tomb_drop(c, word.event_id);
        advance(watermark[c], word.event_id);
        advance(newest_accepted[c], word.event_id);
      end else begin
        fail({what, ": lossless accept processed without an open"});
      end
    end
    advance(newest_processed, word.event_id);
  endtask

  // Close commit of the model, one cycle after the commit
  task automatic model_commit(commit_t item, int commit_cycle);
    int h;
    int c;
    port_mask_t expected;
    port_mask_t unseen;
    close_rec_t rec;
    bit timed_out;
    h = item.handle;
    c = mh[h].cls;
    expected = cfg.cls[c].expected_enabled;
    commit_cycle_of[h] = commit_cycle;

    // An expiry that finds every expected port received is a completion
    timed_out = item.timed_out && ((mh[h].done & expected) != expected);
    mh[h].closed = 1'b1;
    mh[h].timed_out = timed_out;
    mh[h].received = mh[h].done;
    mh[h].discard = timed_out && !cfg.cls[c].forward_partial;
    unseen = expected & ~mh[h].seen;
    exp_unseen[c] += popcount(unseen) * cfg.cls[c].frag_max_cells;
    rec = '{
        handle: handle_t'(h),
        reason: timed_out ? CloseTimedOut : CloseCompleted,
        discard: mh[h].discard,
        received: mh[h].done,
        expected: expected,
        status: '{
            partial: timed_out,
            truncated: mh[h].truncated,
            bcid_mismatch: mh[h].mismatch,
            fragment_error: mh[h].fragment_error,
            data_error: 1'b0
        }
    };
    expected_closes.push_back('{due: commit_cycle + 2, rec: rec});
    if (timed_out) begin
      exp_timed_out[c]++;
      exp_errors.push_back(err_string(
                           '{
                               kind: mh[h].discard ? ErrTimeoutDiscarded : ErrTimeoutForwarded,
                               cls: class_t'(c),
                               port: '0,
                               missing: expected & ~mh[h].done,
                               received: mh[h].done,
                               event_id: mh[h].id,
                               bcid: mh[h].bcid
                           }
                           ));
    end else if (mh[h].truncated) begin
      exp_errors.push_back(err_string(
                           '{
                               kind: ErrTruncated,
                               cls: class_t'(c),
                               port: '0,
                               missing: '0,
                               received: mh[h].done,
                               event_id: mh[h].id,
                               bcid: mh[h].bcid
                           }
                           ));
    end
    retire_due.push_back(commit_cycle + 3);
    retire_handle.push_back(handle_t'(h));
  endtask

  task automatic model_retire(int h);
    int c;
    int set;
    c = mh[h].cls;
    set = mh[h].set;
    mh[h].retired = 1'b1;
    open_events.delete(key_of(mh[h].id));
    if (mh[h].in_cam) begin
      cam_count--;
      cam_class[c]--;
      cam_retired_cycle[key_of(mh[h].id)] = cycle;
      cam_retired_handle[key_of(mh[h].id)] = h;
    end else begin
      open_ways[set]--;
      tomb_count[set]++;
      tombs[set].push_back('{key: key_of(mh[h].id), cls: c,
                           reason: mh[h].timed_out ? CloseTimedOut : CloseCompleted, certain: 1'b1,
                           moved: moved_at_write(mh[h].id), forget_after: -1, opened: 1'b1});
    end
    advance(watermark[c], mh[h].id);
  endtask

  // Release conditions of the model
  function automatic bit walk_needed(int h);
    return mh[h].discard ? mh[h].done != '0 : (mh[h].seen & ~mh[h].received) != '0;
  endfunction

  function automatic void update_ready(int h, int at);
    if (mh[h].used && mh[h].closed && mh[h].sched_released && mh[h].ready_cycle < 0 &&
        (mh[h].seen & ~mh[h].done) == '0 && (!walk_needed(
            h
        ) || mh[h].walk_done)) begin
      mh[h].ready_cycle = at;
      mh[h].join_cycle = at - 1 + ReturnBound;
      if (return_joins.exists(mh[h].join_cycle)) return_joins[mh[h].join_cycle]++;
      else return_joins[mh[h].join_cycle] = 1;
    end
  endfunction

  // Start of run for the model and the environment
  task automatic model_reset();
    for (int h = 0; h < H; h++) begin
      mh[h] = '{default: 0, ready_cycle: -1, join_cycle: -1};
      committed[h] = 1'b0;
    end
    open_events.delete();
    cam_retired_cycle.delete();
    cam_retired_handle.delete();
    return_joins.delete();
    return_count_at.delete();
    return_drained_at.delete();
    return_waiting = 0;
    return_count = 0;
    return_step_cycle = -1;
    returns_reused = 0;
    for (int s = 0; s < S; s++) begin
      tombs[s].delete();
      open_ways[s]  = 0;
      free_ways[s]  = NumWays;
      tomb_count[s] = 0;
    end
    cam_count = 0;
    for (int c = 0; c < C; c++) begin
      cam_class[c] = 0;
      watermark[c] = '{default: 0};
      newest_open[c] = '{default: 0};
      newest_accepted[c] = '{default: 0};
    end
    newest_processed  = '{default: 0};
    newest_seen = '{default: 0};
    opens_since_start = 0;
    wake_total = 0;
    wake_causes = 0;
    jump_candidate = '{default: 0};
    places_free = NumSideEntries;
    places_returning.delete();
    for (int c = 0; c < C; c++) places_held[c] = 0;
    for (int h = 0; h < H; h++) out_of_order_handle[h] = 1'b0;
  endtask

  // Configuration with the derived fields
  task automatic set_config(build_mode_e mode, logic [C-1:0] lossless, logic [C-1:0] ordered,
                            logic [C-1:0] forward, int frag_cells);
    cfg = '0;
    cfg.port_enable = '1;
    cfg.mode = mode;
    cfg.dest_enable = '1;
    cfg.orphan_wait = 16'd64;
    cfg.id_window = id_window_t'(IdWindowReset);
    cfg.num_dests = 3'd4;
    for (int c = 0; c < C; c++) begin
      cfg.cls[c].lossless = lossless[c];
      cfg.cls[c].id_ordered = ordered[c];
      cfg.cls[c].forward_partial = forward[c];
      cfg.cls[c].expected = '1;
      cfg.cls[c].expected_enabled = '1;
      cfg.cls[c].frag_max_cells = frag_cells_t'(frag_cells);
      cfg.cls[c].max_event_cells = cell_count_t'(frag_cells * P);
      cfg.cls[c].timeout = timeout_t'(1000);
    end
  endtask

  // Environment actions
  task automatic send_header(int port, event_id_t id, int cls, int length, bcid_t bcid = 12'h123,
                             int delay = 0, bit expired = 1'b0);
    pending_hdr_t item;
    item.req = '{
        port: port_t'(port),
        event_id: id,
        cls: class_t'(cls),
        bcid: bcid,
        length: length_t'(length),
        wait_expired: expired
    };
    item.sent = -1;
    item.first_sent = -1;
    item.not_before = cycle + delay;
    header_queue.push_back(item);
  endtask

  task automatic send_accept(event_id_t id, int cls, bcid_t bcid = 12'h123, int hint = -1);
    trig_word_t word;
    word = '0;
    word.event_id = id;
    word.cls = class_t'(cls);
    word.bcid = bcid;
    word.hint_valid = hint >= 0;
    word.hint = hint >= 0 ? dest_t'(hint) : '0;
    trig_queue.push_back(word);
  endtask

  // Move the newest ID by one data-driven header, sent with wait_expired so that it needs
  // no agreement, and wait for its answer
  task automatic header_to(int port, event_id_t id, int cls);
    send_header(port, id, cls, 16, 12'h123, 0, 1'b1);
    wait_cycles(10);
    if (!newest_seen.valid || newest_seen.id != id) begin
      fail($sformatf("newest ID %h, wanted %h", newest_seen.id, id));
    end
  endtask

  task automatic close_fragment(int port, int h, int delay = 0, bit error = 1'b0);
    close_jobs.push_back('{due: cycle + delay, port: port, handle: handle_t'(h),
                         cls: class_t'(mh[h].cls), error: error});
  endtask

  task automatic commit_handle(int h, bit timed_out, int delay = 0);
    committed[h] = 1'b1;
    commit_jobs.push_back('{due: cycle + delay, handle: handle_t'(h), timed_out: timed_out});
  endtask

  task automatic sched_release(int h, int delay = 0);
    sched_jobs.push_back('{due: cycle + delay, handle: handle_t'(h)});
  endtask

  bit run_start_next = 1'b0;
  bit run_start_driven = 1'b0;
  int run_start_cycle = -1;

  task automatic run_start_pulse();
    run_start_next = 1'b1;
    wait_cycles(3);
  endtask

  // Start of run in the model: registers and tombstones cleared
  function automatic void model_run_start();
    for (int set = 0; set < S; set++) begin
      free_ways[set] += tomb_count[set];
      tomb_count[set] = 0;
      tombs[set].delete();
    end
    for (int c = 0; c < C; c++) begin
      watermark[c] = '{default: 0};
      newest_open[c] = '{default: 0};
      newest_accepted[c] = '{default: 0};
    end
    newest_processed = '{default: 0};
    newest_seen = '{default: 0};
    opens_since_start = 0;
    jump_candidate = '{default: 0};
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit tb_idle();
    return header_queue.size() == 0 && inflight.size() == 0 && trig_queue.size() == 0 &&
        trig_sent.size() == 0 && retries.size() == 0 && close_jobs.size() == 0 &&
        commit_jobs.size() == 0 && sched_jobs.size() == 0 && walk_jobs.size() == 0 &&
        expected_closes.size() == 0 && retire_due.size() == 0 && !walk_valid && !walk_taken;
  endfunction

  task automatic drain(int limit = 5000);
    int waited = 0;
    while (!tb_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "drain timed out: headers %0d, in flight %0d, accepts %0d and %0d, retries %0d, closes %0d, commits %0d, releases %0d, walks %0d, close records %0d, retires %0d, walk valid %0d",
           header_queue.size(),
           inflight.size(),
           trig_queue.size(),
           trig_sent.size(),
           retries.size(),
           close_jobs.size(),
           commit_jobs.size(),
           sched_jobs.size(),
           walk_jobs.size(),
           expected_closes.size(),
           retire_due.size(),
           walk_valid
           ));
      foreach (retries[i]) begin
        bit low, high;
        admissible(retries[i].req.cls, int'(retries[i].req.event_id % S), cycle, low, high);
        $display("  retry id %h cls %0d wake on accept %0d count %0d, admissible %0d to %0d",
                 retries[i].req.event_id, retries[i].req.cls, retries[i].rsp.wake_on_accept,
                 retries[i].rsp.wake_count, low, high);
      end
      for (int h = 0; h < H; h++) begin
        $display(
            "  handle %0d used %0d closed %0d ready %0d seen %h done %h sched %0d walk %0d/%0d", h,
            mh[h].used, mh[h].closed, mh[h].ready_cycle, mh[h].seen, mh[h].done,
            mh[h].sched_released, mh[h].walk_issued, mh[h].walk_done);
      end
      $display("  release count %0d, admit %b", release_count, admit_ok);
    end
    wait_cycles(20);
  endtask

  // Central monitor: check outputs of this cycle, then drive the next inputs
  always @(negedge clk) begin
    if (rst_n) monitor();
    drive();
  end

  task automatic monitor();
    int d;
    d = cycle - 1;

    // An accept of the same decide cycle may count ahead of a wait answer
    accept_now = stat.accept_received && trig_sent.size() > 0;
    wake_causes = 0;

    // Header response, decided in the cycle before
    if (rsp_valid) begin
      pending_hdr_t item;
      if (inflight.size() == 0) begin
        fail("response without a header");
      end else begin
        item = inflight.pop_front();
        if (cycle - item.sent != 5) fail("header response latency is not five cycles");
        model_header(item, rsp, d);
        last_rsp[item.req.port] = rsp;
        last_rsp_cycle[item.req.port] = cycle;
        responses++;
        if (first_rsp_cycle < 0) first_rsp_cycle = cycle;
        last_any_rsp_cycle = cycle;
        // Close under the class of the event, which the class field need not match
        if (rsp.disp == DispAccept && auto_close) begin
          close_jobs.push_back('{due: cycle + rand_range(1, close_delay_max), port: item.req.port,
                               handle: rsp.handle, cls: class_t'(mh[rsp.handle].cls),
                               error: error_draw()});
        end
        if (rsp.disp == DispRetry) begin
          retries.push_back('{req: item.req, rsp: rsp, first_sent: item.first_sent, at: cycle,
                            stuck: 0});
        end
      end
    end else if (open_valid && cfg.mode == ModeData) begin
      fail("open without a header response");
    end

    // Accept processed in the cycle before
    if (stat.accept_received) begin
      if (trig_sent.size() == 0) fail("accept processed that was never sent");
      else begin
        model_accept(trig_sent.pop_front(), d);
        last_accept_decide = d;
      end
    end else if (open_valid && cfg.mode == ModeTrigger) begin
      fail("open without an accept");
    end
    accept_now = 1'b0;

    // Count every accept from its transfer until its open holds a handle
    if (accepts_idle !== (trig_sent.size() == 0)) begin
      fail($sformatf("accepts idle %b with %0d accepts taken and not decided", accepts_idle,
                     trig_sent.size()));
    end
    if (open_valid && free_handles == handle_count_t'(H)) begin
      fail("event opened while every handle reads free");
    end

    // Accept count against the model
    // Causes that meet in one cycle may count once, so the model takes the count of such a cycle.
    begin
      int behind;
      int ahead;
      behind = int'(wake_count_t'(wake_count_t'(wake_total) - accept_count));
      ahead  = int'(wake_count_t'(accept_count - wake_count_t'(wake_total)));
      // The first accept of a run sets the newest ID at its first decide, so one that waits
      // counts before the model sees it processed
      if (ahead == 1 && cfg.mode == ModeTrigger && !newest_seen.valid && trig_sent.size() > 0) begin
        behind = -1;
      end
      if (behind != 0 && behind != -1 && !(wake_causes > 1 && behind < wake_causes)) begin
        fail($sformatf("accept count %0d, model %0d", accept_count, wake_count_t'(wake_total)));
      end
      wake_total -= behind;
    end

    // Done flags of the closes in the cycle before
    for (int p = 0; p < P; p++) begin
      if (driven_close_valid[p]) begin
        int h;
        h = driven_close[p].handle;
        if (!mh[h].seen[p] || mh[h].done[p]) fail("environment closed a fragment not accepted");
        mh[h].done[p] = 1'b1;
        if (mh[h].closed) exp_late[mh[h].cls]++;
        else if (driven_close[p].fragment_error) mh[h].fragment_error = 1'b1;
        update_ready(h, cycle);
      end
    end

    // Commits of the cycle before
    for (int slot = 0; slot < NumCommitSlots; slot++) begin
      if (driven_commit_valid[slot]) model_commit(driven_commit[slot], cycle - 1);
    end

    // Retires three cycles after their commits
    while (retire_due.size() > 0 && retire_due[0] <= cycle) begin
      void'(retire_due.pop_front());
      model_retire(retire_handle.pop_front());
    end

    // Start of run in the cycle before
    if (run_start_driven) model_run_start();

    // Scheduler releases and walk completions of the cycle before
    if (driven_sched_valid) begin
      mh[driven_sched_handle].sched_released = 1'b1;
      update_ready(driven_sched_handle, cycle);
    end
    if (driven_walk_done_valid) begin
      mh[driven_walk_done_handle].walk_done = 1'b1;
      update_ready(driven_walk_done_handle, cycle);
    end

    // Close records
    for (int slot = 0; slot < NumCommitSlots; slot++) begin
      if (closed_valid[slot]) begin
        int found = -1;
        foreach (expected_closes[i]) begin
          if (found < 0 && expected_closes[i].rec.handle == closed[slot].handle) found = i;
        end
        if (found < 0) begin
          fail($sformatf("unexpected close record for handle %0d", closed[slot].handle));
        end else begin
          if (expected_closes[found].due != cycle) fail("close record out of time");
          if (expected_closes[found].rec != closed[slot]) begin
            fail($sformatf(
                 "close record mismatch for handle %0d: got %p expected %p",
                 closed[slot].handle,
                 closed[slot],
                 expected_closes[found].rec
                 ));
          end
          expected_closes.delete(found);
          last_closed[closed[slot].handle] = closed[slot];
          close_records++;
          if (closed[slot].status.fragment_error) error_close_records++;
          if (auto_sched) sched_release(closed[slot].handle, rand_range(1, sched_delay_max));
        end
      end
    end
    foreach (expected_closes[i]) begin
      if (expected_closes[i].due < cycle) begin
        fail("close record missing");
        expected_closes.delete(i);
        break;
      end
    end

    // Walk jobs taken in the cycle before
    if (walk_taken) begin
      int h;
      port_mask_t mask;
      h = walk_taken_job.handle;
      mask = mh[h].discard ? mh[h].done : (mh[h].seen & ~mh[h].received);
      if (!mh[h].closed || !mh[h].sched_released || (mh[h].seen & ~mh[h].done) != '0) begin
        fail($sformatf("walk job for handle %0d before its conditions", h));
      end
      if (mh[h].walk_issued) fail("second walk job for one handle");
      if (walk_taken_job.ports != mask || walk_taken_job.cls != class_t'(mh[h].cls)) begin
        fail($sformatf(
             "walk job mismatch for handle %0d: ports %h expected %h", h, walk_taken_job.ports, mask
             ));
      end
      mh[h].walk_issued = 1'b1;
      walk_jobs.push_back('{due: cycle + rand_range(1, 10), handle: walk_taken_job.handle});
    end

    // Completion flags against the model
    for (int h = 0; h < H; h++) begin
      port_mask_t expected;
      expected = cfg.cls[mh[h].cls].expected_enabled;
      if (complete[h]) begin
        if (!mh[h].used || mh[h].closed || (mh[h].done & expected) != expected) begin
          fail($sformatf("complete flag of handle %0d not expected", h));
        end
        if (auto_commit && !committed[h] && commit_jobs.size() < 2) commit_handle(h, 1'b0);
      end
    end

    // Statistics, returns and error records
    if (stat.opened) got_opened[stat.opened_cls]++;
    if (stat.late) got_late[stat.header_cls]++;
    if (stat.orphan) got_orphan[stat.header_cls]++;
    if (stat.duplicate) got_duplicate[stat.header_cls]++;
    if (stat.refused) got_refused[stat.header_cls]++;
    if (stat.out_of_order_open) got_out_of_order[stat.header_cls]++;
    if (stat.out_of_order_full) got_out_of_order_full[stat.header_cls]++;
    if (stat.out_of_window) got_out_of_window[stat.header_cls]++;
    if (stat.accept_received) got_accepts[stat.accept_cls]++;
    if (stat.accept_rejected) got_rejected[stat.accept_cls]++;
    for (int slot = 0; slot < NumCommitSlots; slot++) begin
      if (stat.timed_out[slot]) got_timed_out[stat.timed_out_cls[slot]]++;
      if (unseen_return_valid[slot]) begin
        got_unseen[unseen_return_cls[slot]] += int'(unseen_return_cells[slot]);
      end
    end
    if (hold_valid) got_hold[hold_cls]++;
    if (share_return_valid) got_share_return[share_return_cls] += int'(share_return_cells);
    for (int slot = 0; slot < NumErrorSlots; slot++) begin
      if (err_valid[slot]) got_errors.push_back(err_string(err[slot]));
    end

    // Status outputs
    if (int'(cam_used) != cam_count) begin
      fail($sformatf("CAM use %0d, model %0d", cam_used, cam_count));
    end
    step_returns(cycle);
    begin
      int free_min, free_max;
      int use_min[C], use_max[C];
      handle_counts(cycle, free_min, free_max, use_min, use_max);
      // The model releases without regard to pending descriptors
      if (!pending_hold && int'(free_handles) < free_min) begin
        fail($sformatf("free handles %0d below the model %0d", free_handles, free_min));
      end
      if (int'(free_handles) > free_max) begin
        fail($sformatf("free handles %0d above the model %0d", free_handles, free_max));
      end
    end
  endtask

  task automatic drive();
    int commits;
    hdr_valid <= 1'b0;
    out_of_order_freed <= '0;
    close_valid <= '0;
    commit_valid <= '0;
    sched_release_valid <= 1'b0;
    walk_done_valid <= 1'b0;
    driven_close_valid = '0;
    driven_commit_valid = '0;
    driven_sched_valid = 1'b0;
    driven_walk_done_valid = 1'b0;
    run_start_driven = run_start_next && rst_n;
    if (run_start_driven) begin
      run_start_cycle = cycle;
      expire_pending  = 1'b1;
    end
    run_start <= run_start_driven;
    run_start_next = 1'b0;
    if (admit_at.exists(cycle)) begin
      admit_next = admit_at[cycle];
      admit_at.delete(cycle);
    end
    admit_history[cycle] = admit_next;
    admit_wait_history[cycle] = admit_wait_next;
    admit_ok   <= admit_next;
    admit_wait <= admit_wait_next;
    // Count releases as admission would, including its own ledger returns and
    // the end of a wait
    if (rst_n && (release_pulse || (admit_next & ~admit_ok) != '0 ||
                  (admit_wait & ~admit_wait_next) != '0)) begin
      release_count <= release_count + 1'b1;
    end
    if (!rst_n) return;

    // Retried headers wake on a count change or on the orphan wait
    if (auto_resend) begin
      foreach (retries[i]) begin
        retry_t r;
        bit wake;
        r = retries[i];
        wake = r.rsp.wake_on_accept ? accept_count != r.rsp.wake_count :
            release_count != r.rsp.wake_count;
        // Count the orphan wait from the first retry answer, five cycles after the first send
        if (!wake && r.rsp.wake_on_accept &&
            cycle - (r.first_sent + 5) >= int'(cfg.orphan_wait)) begin
          r.req.wait_expired = 1'b1;
          wake = 1'b1;
        end
        // A port must not sleep through a state in which its header could open
        if (!wake && !r.rsp.wake_on_accept) begin
          bit low, high;
          admissible(r.req.cls, int'(r.req.event_id % S), cycle, low, high);
          if (out_of_order(r.req.cls, r.req.event_id) && !place_available_at(r.req.cls, cycle)) begin
            low = 1'b0;
          end
          retries[i].stuck = low ? r.stuck + 1 : 0;
          if (retries[i].stuck > resend_limit) begin
            fail($sformatf("retried header id %h missed its wake-up", r.req.event_id));
            wake = 1'b1;
          end
        end
        if (wake) begin
          header_queue.push_back('{req: r.req, sent: -1, first_sent: r.first_sent, not_before: 0});
          retries.delete(i);
          break;
        end
      end
    end

    // One header per cycle, none ahead of its cycle
    if (header_queue.size() > 0 && hdr_ready && cycle >= header_queue[0].not_before) begin
      pending_hdr_t item;
      item = header_queue.pop_front();
      item.sent = cycle;
      if (first_expired && expire_pending && cfg.mode == ModeData) begin
        item.req.wait_expired = 1'b1;
        expire_pending = 1'b0;
      end
      last_sent_cycle[item.req.port] = cycle;
      if (item.first_sent < 0) item.first_sent = cycle;
      hdr_valid <= 1'b1;
      hdr <= item.req;
      inflight.push_back(item);
    end

    // A waiting accept must open once admission allows it
    if (trig_sent.size() > 0 && cfg.mode == ModeTrigger) begin
      bit low, high;
      admissible(trig_sent[0].cls, int'(trig_sent[0].event_id % S), cycle, low, high);
      accept_stuck = low ? accept_stuck + 1 : 0;
      if (accept_stuck > resend_limit) begin
        fail($sformatf("accept id %h waits while admissible", trig_sent[0].event_id));
        accept_stuck = 0;
      end
    end else begin
      accept_stuck = 0;
    end

    // Accepts held until taken
    trig_valid <= 1'b0;
    if (trig_queue.size() > 0) begin
      trig_valid <= 1'b1;
      trig <= trig_queue[0];
      if (trig_ready) trig_sent.push_back(trig_queue.pop_front());
    end

    // Fragment closes, the oldest due one per port and cycle
    for (int i = 0; i < close_jobs.size(); i++) begin
      if (close_jobs[i].due <= cycle && !driven_close_valid[close_jobs[i].port]) begin
        driven_close_valid[close_jobs[i].port] = 1'b1;
        driven_close[close_jobs[i].port] = '{
            handle: close_jobs[i].handle,
            cls: close_jobs[i].cls,
            unused_grant: '0,
            fragment_error: close_jobs[i].error
        };
        close_jobs.delete(i);
        i--;
      end
    end
    close_valid <= driven_close_valid;
    close <= driven_close;

    // Commits, two per cycle
    commits = 0;
    for (int i = 0; i < commit_jobs.size() && commits < NumCommitSlots; i++) begin
      if (commit_jobs[i].due <= cycle) begin
        driven_commit_valid[commits] = 1'b1;
        driven_commit[commits] = '{
            handle: commit_jobs[i].handle,
            timed_out: commit_jobs[i].timed_out
        };
        commit_jobs.delete(i);
        i--;
        commits++;
      end
    end
    commit_valid <= driven_commit_valid;
    commit <= driven_commit;

    // Scheduler release and walker completion, one each per cycle
    foreach (sched_jobs[i]) begin
      if (sched_jobs[i].due <= cycle) begin
        driven_sched_valid  = 1'b1;
        driven_sched_handle = sched_jobs[i].handle;
        sched_jobs.delete(i);
        break;
      end
    end
    sched_release_valid  <= driven_sched_valid;
    sched_release_handle <= driven_sched_handle;

    // The scheduler frees an out-of-order place by the release of its event at the latest
    begin
      side_count_t [C-1:0] freed;
      freed = '0;
      if (driven_sched_valid && out_of_order_handle[driven_sched_handle]) begin
        int c;
        c = mh[driven_sched_handle].cls;
        freed[c] = 1'b1;
        out_of_order_handle[driven_sched_handle] = 1'b0;
        places_returning.push_back('{at: cycle, cls: c});
      end
      out_of_order_freed <= freed;
    end
    foreach (walk_jobs[i]) begin
      if (walk_jobs[i].due <= cycle) begin
        driven_walk_done_valid  = 1'b1;
        driven_walk_done_handle = walk_jobs[i].handle;
        walk_jobs.delete(i);
        break;
      end
    end
    walk_done_valid  <= driven_walk_done_valid;
    walk_done_handle <= driven_walk_done_handle;
    begin
      logic ready;
      ready = rand_range(0, 3) != 0;
      walk_ready <= ready;
      walk_taken = walk_valid && ready;
      walk_taken_job = walk;
    end

    // Time out events open for too long, as the close commit would
    if (timeout_cycles > 0) begin
      for (int h = 0; h < H && commit_jobs.size() < 2; h++) begin
        if (mh[h].used && !mh[h].closed && !committed[h] && cycle - mh[h].opened_at > timeout_cycles) begin
          commit_handle(h, 1'b1);
        end
      end
    end

    // Forget committed flags of handles the table opens again
    if (open_valid) committed[open_rec.handle] = 1'b0;
  endtask

  // Compare the totals kept by the model and seen at the outputs
  task automatic check_totals();
    int sum[11];
    int exp_late_total;
    sum = '{default: 0};
    exp_late_total = late_either;
    for (int c = 0; c < C; c++) begin
      sum[0] += got_opened[c];
      sum[1] += got_late[c];
      sum[2] += got_orphan[c];
      sum[3] += got_duplicate[c];
      sum[4] += got_refused[c];
      sum[5] += got_accepts[c];
      sum[6] += got_rejected[c];
      sum[7] += got_timed_out[c];
      sum[8] += got_out_of_order[c];
      sum[9] += got_out_of_order_full[c];
      sum[10] += got_out_of_window[c];
    end
    $display(
        "totals: %0d responses, %0d opened, %0d late, %0d orphans, %0d duplicates, %0d refused, %0d accepts, %0d rejected, %0d timed out, %0d error records",
        responses, sum[0], sum[1], sum[2], sum[3], sum[4], sum[5], sum[6], sum[7],
        got_errors.size());
    $display("totals: %0d out-of-order opens, %0d refused for a place, %0d out of window", sum[8],
             sum[9], sum[10]);
    for (int c = 0; c < C; c++) begin
      if (exp_opened[c] != got_opened[c])
        fail($sformatf("class %0d opened %0d, expected %0d", c, got_opened[c], exp_opened[c]));
      exp_late_total += exp_late[c];
      if (got_late[c] < exp_late[c] || got_late[c] > exp_late[c] + exp_late_either[c]) begin
        fail($sformatf(
             "class %0d late %0d, expected %0d to %0d",
             c,
             got_late[c],
             exp_late[c],
             exp_late[c] + exp_late_either[c]
             ));
      end
      if (exp_orphan[c] != got_orphan[c])
        fail($sformatf("class %0d orphans %0d, expected %0d", c, got_orphan[c], exp_orphan[c]));
      if (exp_duplicate[c] != got_duplicate[c])
        fail($sformatf(
             "class %0d duplicates %0d, expected %0d", c, got_duplicate[c], exp_duplicate[c]));
      if (exp_refused[c] != got_refused[c])
        fail($sformatf("class %0d refused %0d, expected %0d", c, got_refused[c], exp_refused[c]));
      if (exp_out_of_order[c] != got_out_of_order[c])
        fail($sformatf(
             "class %0d out-of-order opens %0d, expected %0d", c, got_out_of_order[c],
             exp_out_of_order[c]));
      if (exp_out_of_order_full[c] != got_out_of_order_full[c])
        fail($sformatf(
             "class %0d out-of-order refusals %0d, expected %0d", c, got_out_of_order_full[c],
             exp_out_of_order_full[c]));
      if (exp_out_of_window[c] != got_out_of_window[c])
        fail($sformatf(
             "class %0d out of window %0d, expected %0d", c, got_out_of_window[c],
             exp_out_of_window[c]));
      if (exp_accepts[c] != got_accepts[c])
        fail($sformatf("class %0d accepts %0d, expected %0d", c, got_accepts[c], exp_accepts[c]));
      if (exp_rejected[c] != got_rejected[c])
        fail($sformatf("class %0d rejected %0d, expected %0d", c, got_rejected[c], exp_rejected[c]
             ));
      if (exp_timed_out[c] != got_timed_out[c])
        fail($sformatf(
             "class %0d timed out %0d, expected %0d", c, got_timed_out[c], exp_timed_out[c]));
      if (exp_hold[c] != got_hold[c])
        fail($sformatf("class %0d holds %0d, expected %0d", c, got_hold[c], exp_hold[c]));
      if (exp_share_return[c] != got_share_return[c])
        fail(
            $sformatf(
            "class %0d share returns %0d, expected %0d", c, got_share_return[c], exp_share_return[c]
            ));
      if (exp_unseen[c] != got_unseen[c])
        fail($sformatf("class %0d unseen returns %0d, expected %0d", c, got_unseen[c], exp_unseen[c]
             ));
    end
    if (sum[1] != exp_late_total) begin
      fail($sformatf("late %0d in all, expected %0d", sum[1], exp_late_total));
    end
    exp_errors.sort();
    got_errors.sort();
    if (exp_errors != got_errors) begin
      fail($sformatf(
           "error records differ: %0d seen, %0d expected", got_errors.size(), exp_errors.size()));
      foreach (got_errors[i]) $display("  seen     %s", got_errors[i]);
      foreach (exp_errors[i]) $display("  expected %s", exp_errors[i]);
    end
  endtask

  // Ledger balance: with every event closed, each held share is a grant or was returned
  task automatic check_ledger();
    for (int c = 0; c < C; c++) begin
      int held;
      held = got_hold[c] * int'(cfg.cls[c].max_event_cells);
      if (held - got_share_return[c] - got_unseen[c] != exp_granted[c]) begin
        fail($sformatf(
             "class %0d ledger: held %0d, returned %0d and %0d, granted %0d",
             c,
             held,
             got_share_return[c],
             got_unseen[c],
             exp_granted[c]
             ));
      end
    end
  endtask

  // Time out every event still open so that the ledger can balance
  task automatic close_all();
    wait_cycles(40);
    for (int h = 0; h < H; h++) begin
      if (mh[h].used && !mh[h].closed && !committed[h]) commit_handle(h, 1'b1);
    end
  endtask

  task automatic expect_rsp(int port, disp_e disp, drop_reason_e reason = DropNone);
    if (last_rsp[port].disp != disp || (disp == DispDrop && last_rsp[port].reason != reason)) begin
      fail($sformatf(
           "port %0d: response disp %0d reason %0d, wanted disp %0d reason %0d",
           port,
           last_rsp[port].disp,
           last_rsp[port].reason,
           disp,
           reason
           ));
    end
  endtask

  `include "tb_evb_event_table_tests.svh"

  initial begin
    int seed;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed;
    error_rng_state = seed;
    $display("event table test %s, seed %0d, %0d ports, %0d handles, %0d sets, %0d CAM entries",
             test_name, seed, P, H, S, E);
    set_config(ModeData, '1, '0, '0, 4);
    admit_ok = '1;
    admit_wait = '0;
    run_start = 1'b0;
    release_count = '0;
    out_of_order_freed = '0;
    hdr_valid = 1'b0;
    hdr = '0;
    trig_valid = 1'b0;
    trig = '0;
    close_valid = '0;
    close = '0;
    desc_pending = '0;
    commit_valid = '0;
    commit = '0;
    sched_release_valid = 1'b0;
    sched_release_handle = '0;
    walk_ready = 1'b1;
    walk_done_valid = 1'b0;
    walk_done_handle = '0;
    model_reset();
    run_test();
    drain();
    close_all();
    drain();
    check_totals();
    check_ledger();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #5_000_000;
    $display("TEST FAILED: simulation time limit");
    $finish;
  end

endmodule
