// Admission testbench

module tb_evb_admit;
  import evb_pkg::*;

  localparam int unsigned MaxEvents = 256;
  localparam int unsigned QuietCycles = 22;
  localparam int unsigned WakeLimit = 20;
  localparam int unsigned MaxCharges = 64;

  // What the reference knows of BUSY cause 0
  localparam int SpaceClear = 0;
  localparam int SpaceBusy = 1;
  localparam int SpaceUnknown = 2;

  // One open event of the reference, with its cells by state
  typedef struct {
    bit active;
    bit committed;
    int cls;
    int share;
    int unseen;
    int granted;
    int allocated;
    longint opened;
  } event_t;

  // Holders of charges
  localparam int HolderMonitor = 0;
  localparam int HolderSpy = 1;
  localparam int HolderAny = 2;

  // One charge of the reference: its holder, its cells, and the cells it
  // covers that a primary has read with the keep bit and not yet freed
  typedef struct {
    bit active;
    int holder;
    int cells;
    int held;
  } charge_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic reinit;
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
  port_mask_t close_valid;
  frag_close_t [NumPorts-1:0] close;
  logic [NumFreeSlots-1:0] free_valid;
  cell_free_t [NumFreeSlots-1:0] free;
  cell_count_t allocated_cells;
  wake_count_t release_count;
  cell_count_t [NumClasses-1:0] reservable;
  cell_count_t mon_room;
  logic [NumCommitSlots-1:0] mon_charge_valid;
  cell_count_t [NumCommitSlots-1:0] mon_charge_cells;
  logic mon_return_valid;
  cell_count_t mon_return_cells;
  cell_count_t mon_charged;
  cell_count_t spy_room;
  logic spy_charge_valid;
  cell_count_t spy_charge_cells;
  logic spy_return_valid;
  cell_count_t spy_return_cells;
  cell_count_t spy_charged;
  cell_count_t hold_leak_cells;
  logic [NumDests-1:0] credit_valid;
  class_credit_t [NumDests-1:0] credit;

  // Reference ledger and events
  event_t events[MaxEvents];
  longint used[NumClasses];
  longint allocated_total;
  charge_t charges[MaxCharges];
  longint charged;
  longint spy_charged_ref;
  longint leaked;
  bit charges_on;
  int charge_count;
  int credit_count;
  int held_free_count;
  int return_count;
  int room_checks;
  int headroom_checks;
  int headroom_limited;
  int leak_count;
  int spy_charge_count;
  int spy_return_count;
  int joint_charge_count;
  int joint_return_count;
  int spy_room_checks;
  int space_state;
  int errors;
  int safety_checks;
  int exact_checks;
  int wake_checks;
  int holds;
  int refused_cycles;
  int pool_admits;
  int threshold_refusals;
  logic decided_valid;
  class_t decided_cls;
  logic [NumClasses-1:0] last_admit_ok;
  longint cycle;
  int seed;
  int hold_percent;
  string test_name;

  evb_admit dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .reinit_i(reinit),
      .admit_ok_o(admit_ok),
      .admit_wait_o(admit_wait),
      .hold_valid_i(hold_valid),
      .hold_cls_i(hold_cls),
      .share_return_valid_i(share_return_valid),
      .share_return_cls_i(share_return_cls),
      .share_return_cells_i(share_return_cells),
      .unseen_return_valid_i(unseen_return_valid),
      .unseen_return_cls_i(unseen_return_cls),
      .unseen_return_cells_i(unseen_return_cells),
      .table_release_i(table_release),
      .close_valid_i(close_valid),
      .close_i(close),
      .free_valid_i(free_valid),
      .free_i(free),
      .mon_room_o(mon_room),
      .mon_charge_valid_i(mon_charge_valid),
      .mon_charge_cells_i(mon_charge_cells),
      .mon_return_valid_i(mon_return_valid),
      .mon_return_cells_i(mon_return_cells),
      .mon_charged_o(mon_charged),
      .spy_room_o(spy_room),
      .spy_charge_valid_i(spy_charge_valid),
      .spy_charge_cells_i(spy_charge_cells),
      .spy_return_valid_i(spy_return_valid),
      .spy_return_cells_i(spy_return_cells),
      .spy_charged_o(spy_charged),
      .hold_leak_cells_i(hold_leak_cells),
      .credit_valid_i(credit_valid),
      .credit_i(credit),
      .allocated_cells_i(allocated_cells),
      .release_count_o(release_count),
      .reservable_o(reservable)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR: tb_evb_admit: %0t: %s", $time, what);
  endtask

  // Reference admission rule, written from the ledger definition
  function automatic longint reserve_of(int c);
    return longint'(cfg.cls[c].effective_reserved);
  endfunction

  function automatic longint event_of(int c);
    return longint'(cfg.cls[c].max_event_cells);
  endfunction

  function automatic longint max0(longint value);
    return (value < 0) ? 0 : value;
  endfunction

  function automatic longint shared_use(int c);
    return max0(used[c] - reserve_of(c));
  endfunction

  // Charges of both holders and leaked cells are taken from the shared pool
  function automatic longint free_shared();
    longint pool;
    pool = NumCells - charged - spy_charged_ref - leaked;
    for (int c = 0; c < NumClasses; c++) pool -= reserve_of(c) + shared_use(c);
    return pool;
  endfunction

  function automatic longint largest_event();
    longint largest;
    largest = 0;
    for (int c = 0; c < NumClasses; c++) if (event_of(c) > largest) largest = event_of(c);
    return largest;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic int alpha_log2(int c);
    return int'($signed(cfg.cls[c].alpha_log2));
  endfunction

  // Class c may reserve one more maximum event without breaking the pool
  function automatic bit pool_safe(int c);
    longint after;
    if (used[c] + event_of(c) <= reserve_of(c)) return 1;
    after = max0(used[c] + event_of(c) - reserve_of(c));
    return (after - shared_use(c)) <= free_shared();
  endfunction

  // The full rule, with the dynamic threshold on the shared use after the
  // event, and room for the open the table may be deciding with the flags of
  // the previous cycle: of class c in the reserve, and of the largest flagged
  // class in the pool
  function automatic bit ideal_ok(int c);
    longint after;
    longint free;
    longint in_flight;
    bit below;
    if (cfg.invalid) return 0;
    if (used[c] + event_of(c) + (last_admit_ok[c] ? event_of(c) : 0) <= reserve_of(c)) return 1;
    in_flight = 0;
    for (int k = 0; k < NumClasses; k++) begin
      if (last_admit_ok[k] && event_of(k) > in_flight) in_flight = event_of(k);
    end
    after = max0(used[c] + event_of(c) - reserve_of(c));
    free  = free_shared();
    if (alpha_log2(c) >= 0) below = after < (free * (longint'(1) << alpha_log2(c)));
    else below = (after * (longint'(1) << -alpha_log2(c))) < free;
    return ((after - shared_use(c)) + in_flight <= free) && below;
  endfunction

  // An event of the given cells fits the reserve of class c, or the free
  // shared cells with the shared use after it below alpha times the free
  // shared cells before it
  function automatic bit fits_event(int c, longint cells);
    longint after;
    longint free;
    if (used[c] + cells <= reserve_of(c)) return 1;
    after = max0(used[c] + cells - reserve_of(c));
    free  = free_shared();
    if (after - shared_use(c) > free) return 0;
    if (alpha_log2(c) >= 0) return after < (free * (longint'(1) << alpha_log2(c)));
    return (after * (longint'(1) << -alpha_log2(c))) < free;
  endfunction

  // Cells class c could still reserve: the largest event that fits, found
  // by bisection, at most the buffer
  function automatic longint ideal_reservable(int c);
    longint low;
    longint high;
    if (!fits_event(c, 0)) return 0;
    if (fits_event(c, NumCells)) return NumCells;
    low  = 0;
    high = NumCells;
    while (high - low > 1) begin
      longint middle;
      middle = (low + high) / 2;
      if (fits_event(c, middle)) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // BUSY cause 0 watches the enabled lossless classes
  function automatic bit watched(int c);
    return cfg.cls[c].lossless && (cfg.cls[c].expected_enabled != '0);
  endfunction

  function automatic longint space_level();
    return longint'(cfg.xoff_cells) + longint'(cfg.headroom_cells);
  endfunction

  // Cells a charge may take before a watched class falls below the BUSY
  // level: a charge of X lowers the free shared cells by X and the threshold
  // room by X times alpha, so the slack is divided by alpha, at least 1
  function automatic longint headroom_room();
    longint room;
    room = NumCells;
    for (int c = 0; c < NumClasses; c++) begin
      longint slack;
      longint divisor;
      if (!watched(c)) continue;
      slack   = ideal_reservable(c) - space_level();
      divisor = (alpha_log2(c) > 0) ? (longint'(1) << alpha_log2(c)) : 1;
      slack   = (slack < 0) ? 0 : slack / divisor;
      if (slack < room) room = slack;
    end
    return room;
  endfunction

  // Follow cause 0 at a settled point: set below the level, released above
  // XON, kept in between
  task automatic update_space();
    bit low;
    bit high;
    low  = 0;
    high = 1;
    for (int c = 0; c < NumClasses; c++) begin
      if (!watched(c)) continue;
      if (ideal_reservable(c) < space_level()) low = 1;
      if (!(ideal_reservable(c) > longint'(cfg.xon_cells))) high = 0;
    end
    if (low) space_state = SpaceBusy;
    else if (high) space_state = SpaceClear;
  endtask

  // The room of a settled state with no race, from the three terms
  function automatic longint expected_room();
    longint room;
    if (cfg.invalid || space_state != SpaceClear) return 0;
    room = min2(longint'(cfg.mon_cells) - charged, free_shared() - 2 * largest_event());
    room = min2(room, headroom_room());
    return max0(room);
  endfunction

  // The spy's room of a settled state: its own cap with the same pool and
  // headroom terms
  function automatic longint expected_spy_room();
    longint room;
    if (cfg.invalid || space_state != SpaceClear) return 0;
    room = min2(longint'(cfg.spy_cells) - spy_charged_ref, free_shared() - 2 * largest_event());
    room = min2(room, headroom_room());
    return max0(room);
  endfunction

  // Derive the loaded fields as the configuration load does
  task automatic derive_config();
    longint total;
    total = 0;
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].expected_enabled = cfg.cls[c].expected & cfg.port_enable;
      cfg.cls[c].max_event_cells =
          cell_count_t'(cfg.cls[c].frag_max_cells * $countones(cfg.cls[c].expected_enabled));
      if (cfg.cls[c].lossless && cfg.cls[c].expected_enabled != '0 &&
          cfg.cls[c].max_event_cells > cfg.cls[c].reserved_cells) begin
        cfg.cls[c].effective_reserved = cfg.cls[c].max_event_cells;
      end else begin
        cfg.cls[c].effective_reserved = cfg.cls[c].reserved_cells;
      end
      total += cfg.cls[c].effective_reserved;
    end
    cfg.invalid = (total > NumCells) || (cfg.mon_cells > NumCells) || (cfg.spy_cells > NumCells);
    space_state = SpaceUnknown;
  endtask

  // Random class setup; reserve_style picks zero, small, or whole-buffer reservations
  task automatic random_config(int reserve_style, int signed alpha);
    longint others;
    cfg = '0;
    cfg.mon_cells =
        cell_count_t'(($urandom_range(1) == 1) ? NumCells : $urandom_range(NumCells / 4));
    cfg.spy_cells =
        cell_count_t'(($urandom_range(1) == 1) ? NumCells : $urandom_range(NumCells / 4));
    if ($urandom_range(2) != 0) begin
      cfg.xoff_cells = cell_count_t'($urandom_range(NumCells / 2));
      cfg.headroom_cells = cell_count_t'($urandom_range(NumCells / 4));
      cfg.xon_cells = cell_count_t'($urandom_range(NumCells));
    end
    cfg.port_enable = port_mask_t'($urandom);
    if (cfg.port_enable == '0) cfg.port_enable = '1;
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].lossless = 1'($urandom_range(1));
      cfg.cls[c].expected = port_mask_t'($urandom);
      if ((cfg.cls[c].expected & cfg.port_enable) == '0) cfg.cls[c].expected = cfg.port_enable;
      cfg.cls[c].frag_max_cells = frag_cells_t'($urandom_range(1, NumCells / (NumPorts * 16) + 1));
      cfg.cls[c].alpha_log2 = 3'(alpha);
      if ($urandom_range(3) == 0) cfg.cls[c].alpha_log2 = 3'($urandom_range(7));
      case (reserve_style)
        0: cfg.cls[c].reserved_cells = '0;
        1: cfg.cls[c].reserved_cells = cell_count_t'($urandom_range(NumCells / 8));
        default: cfg.cls[c].reserved_cells = '0;
      endcase
    end
    derive_config();

    // Give class 0 the rest of the buffer so the shared pool is empty
    if (reserve_style == 2) begin
      others = 0;
      for (int c = 1; c < NumClasses; c++) others += cfg.cls[c].effective_reserved;
      cfg.cls[0].reserved_cells = cell_count_t'(NumCells - others);
      derive_config();
    end
  endtask

  // Clear every move
  task automatic drive_idle();
    share_return_valid = 1'b0;
    share_return_cls = '0;
    share_return_cells = '0;
    unseen_return_valid = '0;
    unseen_return_cls = '0;
    unseen_return_cells = '0;
    table_release = 1'b0;
    close_valid = '0;
    close = '0;
    free_valid = '0;
    free = '0;
    reinit = 1'b0;
    mon_charge_valid = '0;
    mon_charge_cells = '0;
    mon_return_valid = 1'b0;
    mon_return_cells = '0;
    spy_charge_valid = 1'b0;
    spy_charge_cells = '0;
    spy_return_valid = 1'b0;
    spy_return_cells = '0;
    hold_leak_cells = '0;
    credit_valid = '0;
    credit = '0;
  endtask

  // Forget every event, as a reset or a leak reinitialization does
  task automatic clear_reference();
    for (int e = 0; e < MaxEvents; e++) events[e].active = 0;
    for (int c = 0; c < NumClasses; c++) used[c] = 0;
    for (int r = 0; r < MaxCharges; r++) charges[r].active = 0;
    charged = 0;
    spy_charged_ref = 0;
    leaked = 0;
    allocated_total = 0;
    allocated_cells = '0;
  endtask

  function automatic int pick_event(int kind);
    int start;
    start = $urandom_range(MaxEvents - 1);
    for (int i = 0; i < MaxEvents; i++) begin
      int e;
      e = (start + i) % MaxEvents;
      if (!events[e].active) continue;
      case (kind)
        0:
        if (!events[e].committed && events[e].unseen >= events[e].share &&
            cycle > events[e].opened + 3)
          return e;
        1: if (events[e].granted > 0) return e;
        2: if (events[e].allocated > 0) return e;
        3: if (!events[e].committed) return e;
        default:
        if (events[e].committed && events[e].granted == 0 &&
                     events[e].allocated == 0 && events[e].unseen == 0)
          return e;
      endcase
    end
    return -1;
  endfunction

  // Check the admission flags against the pool after every hold issued so far
  task automatic check_safety();
    longint total;
    total = 0;
    if ((admit_ok & admit_wait) != '0) fail("a class both admitted and waiting");
    if (admit_wait != '0 && cfg.invalid) fail("admission waits with an invalid configuration");
    for (int c = 0; c < NumClasses; c++) begin
      total += used[c];
      if (used[c] < 0) fail($sformatf("reference ledger %0d negative", c));
      if (admit_ok[c] === 1'b1) begin
        safety_checks++;
        if (!pool_safe(c) || cfg.invalid) begin
          fail($sformatf(
               "class %0d admitted with used %0d, event %0d, free shared %0d",
               c,
               used[c],
               event_of(
                   c
               ),
               free_shared()
               ));
        end
      end
    end
    if (total > NumCells) fail($sformatf("ledger total %0d above the buffer", total));
    if (free_shared() < 0) begin
      fail($sformatf("charges %0d and class use leave %0d free shared cells", charged, free_shared()
           ));
    end
    if (charged > longint'(cfg.mon_cells)) begin
      fail($sformatf("charges %0d above the cap %0d", charged, cfg.mon_cells));
    end
    if (longint'(mon_charged) != charged) begin
      fail($sformatf("MON_CHARGED %0d, expected %0d", mon_charged, charged));
    end
    if (longint'(mon_room) > longint'(cfg.mon_cells) - charged) begin
      fail($sformatf(
           "room %0d above the cap %0d less the charges %0d", mon_room, cfg.mon_cells, charged));
    end
    if (spy_charged_ref > longint'(cfg.spy_cells)) begin
      fail($sformatf("spy charges %0d above the cap %0d", spy_charged_ref, cfg.spy_cells));
    end
    if (longint'(spy_charged) != spy_charged_ref) begin
      fail($sformatf("SPY_CHARGED %0d, expected %0d", spy_charged, spy_charged_ref));
    end
    if (longint'(spy_room) > longint'(cfg.spy_cells) - spy_charged_ref) begin
      fail($sformatf(
           "spy room %0d above the cap %0d less the charges %0d",
           spy_room,
           cfg.spy_cells,
           spy_charged_ref
           ));
    end
    check_headroom_bound();
  endtask

  // In every cycle the room stays within what the watched classes can give
  // up, after every hold the unit has been sent; the hold driven now is not
  // sent yet
  task automatic check_headroom_bound();
    longint bound;
    if (hold_valid) used[hold_cls] -= event_of(int'(hold_cls));
    bound = headroom_room();
    if (hold_valid) used[hold_cls] += event_of(int'(hold_cls));
    headroom_checks++;
    if (longint'(mon_room) > bound) begin
      fail($sformatf("room %0d above the headroom bound %0d", mon_room, bound));
    end
    if (longint'(spy_room) > bound) begin
      fail($sformatf("spy room %0d above the headroom bound %0d", spy_room, bound));
    end
  endtask

  // Compare the settled room with the rule: never above the cap less the
  // charges or the free shared cells, and at least that less two of the
  // largest events, which cover the open in the cycle after and the one
  // decided then
  task automatic check_room(string where);
    longint high;
    longint low;
    longint headroom;
    longint free;
    longint pool;
    update_space();
    headroom = headroom_room();
    free = free_shared();
    pool = free - 2 * largest_event();

    // Take the monitor's room, then the spy's with its own cap
    for (int holder = HolderMonitor; holder <= HolderSpy; holder++) begin
      longint cap_left;
      longint room;
      cap_left = (holder == HolderSpy) ? longint'(cfg.spy_cells) - spy_charged_ref :
          longint'(cfg.mon_cells) - charged;
      room = (holder == HolderSpy) ? longint'(spy_room) : longint'(mon_room);
      if (holder == HolderSpy) spy_room_checks++;
      else room_checks++;
      high = min2(cap_left, free);
      low  = min2(cap_left, pool);
      if (holder == HolderMonitor && headroom < low) headroom_limited++;
      high = min2(high, headroom);
      low  = min2(low, headroom);
      if (cfg.invalid || space_state == SpaceBusy) high = 0;
      high = max0(high);
      low  = min2(max0(low), high);
      if (space_state == SpaceUnknown) low = 0;
      if (room > high || room < low) begin
        fail($sformatf(
             "%s: %s %0d, expected %0d to %0d (cap less charges %0d, free shared %0d)",
             where,
             (holder == HolderSpy) ? "spy room" : "room",
             room,
             low,
             high,
             cap_left,
             free
             ));
      end
    end
  endtask

  // Spy room that the rule gives exactly
  task automatic expect_spy_room(longint expected, string where);
    spy_room_checks++;
    if (longint'(spy_room) != expected) begin
      fail($sformatf("%s: spy room %0d, expected %0d", where, spy_room, expected));
    end
  endtask

  // Room that the rule gives exactly while the pool is not the limit
  task automatic expect_room(longint expected, string where);
    room_checks++;
    if (longint'(mon_room) != expected) begin
      fail($sformatf("%s: room %0d, expected %0d", where, mon_room, expected));
    end
  endtask

  // Compare the settled outputs with the full rule
  task automatic check_exact(string where, bit with_reservable = 1);
    if (admit_wait !== '0) fail($sformatf("%s: admission waits at a settled point", where));
    for (int c = 0; c < NumClasses; c++) begin
      exact_checks++;
      if (admit_ok[c] !== ideal_ok(c)) begin
        fail($sformatf(
             "%s: class %0d admit %b, expected %b (used %0d, event %0d, free %0d)",
             where,
             c,
             admit_ok[c],
             ideal_ok(
                 c
             ),
             used[c],
             event_of(
                 c
             ),
             free_shared()
             ));
      end
      if (admit_ok[c] && !(used[c] + event_of(c) <= reserve_of(c))) pool_admits++;
      if (!ideal_ok(c) && pool_safe(c) && !cfg.invalid) threshold_refusals++;
      if (with_reservable && longint'(reservable[c]) != ideal_reservable(c)) begin
        fail($sformatf(
             "%s: class %0d reservable %0d, expected %0d",
             where,
             c,
             reservable[c],
             ideal_reservable(
                 c
             )
             ));
      end
    end
  endtask

  // Open an event of class c
  task automatic open_event(int c);
    for (int e = 0; e < MaxEvents; e++) begin
      if (!events[e].active) begin
        events[e].active = 1;
        events[e].committed = 0;
        events[e].cls = c;
        events[e].share = int'(cfg.cls[c].frag_max_cells);
        events[e].unseen = int'(event_of(c));
        events[e].granted = 0;
        events[e].allocated = 0;
        events[e].opened = cycle;
        used[c] += event_of(c);
        decided_valid = 1'b1;
        decided_cls   = class_t'(c);
        holds++;
        return;
      end
    end
  endtask

  function automatic int pick_charge(int kind, int holder = HolderAny);
    int start;
    start = $urandom_range(MaxCharges - 1);
    for (int i = 0; i < MaxCharges; i++) begin
      int r;
      r = (start + i) % MaxCharges;
      if (!charges[r].active) continue;
      if (holder != HolderAny && charges[r].holder != holder) continue;
      case (kind)
        0: if (charges[r].held < charges[r].cells) return r;
        1: if (charges[r].held > 0) return r;
        default: if (charges[r].held == 0) return r;
      endcase
    end
    return -1;
  endfunction

  function automatic int free_charge_slot();
    for (int r = 0; r < MaxCharges; r++) if (!charges[r].active) return r;
    return -1;
  endfunction

  // Raise charges within the room, in one or both slots
  task automatic raise_charges(longint total, bit both);
    longint first;
    first = both ? longint'($urandom_range(1, int'(total) - 1)) : total;
    for (int s = 0; s < NumCommitSlots; s++) begin
      int r;
      longint cells;
      cells = (s == 0) ? first : total - first;
      if (cells <= 0) continue;
      r = free_charge_slot();
      if (r < 0) return;
      charges[r].active = 1;
      charges[r].holder = HolderMonitor;
      charges[r].cells  = int'(cells);
      charges[r].held   = 0;
      charged += cells;
      charge_count++;
      mon_charge_valid[s] = 1'b1;
      mon_charge_cells[s] = cell_count_t'(cells);
    end
  endtask

  // Raise the spy's charge of this cycle
  task automatic raise_spy_charge(longint cells);
    int r;
    if (cells <= 0) return;
    r = free_charge_slot();
    if (r < 0) return;
    charges[r].active = 1;
    charges[r].holder = HolderSpy;
    charges[r].cells  = int'(cells);
    charges[r].held   = 0;
    spy_charged_ref += cells;
    spy_charge_count++;
    if (mon_charge_valid != '0) joint_charge_count++;
    spy_charge_valid = 1'b1;
    spy_charge_cells = cell_count_t'(cells);
  endtask

  // Cells of the monitor's charges driven in this cycle
  function automatic longint mon_charges_now();
    longint total;
    total = 0;
    for (int s = 0; s < NumCommitSlots; s++) begin
      if (mon_charge_valid[s]) total += longint'(mon_charge_cells[s]);
    end
    return total;
  endfunction

  // Return one charge whole; the cells a release walk could not reach are
  // leaked until the next reinit. The monitor and the spy can each return one
  // charge in a cycle, and the unreached cells of both arrive as one count.
  task automatic return_charge(int r, bit leave_unreached);
    int unreached;
    unreached = leave_unreached ? charges[r].held : 0;
    if (!leave_unreached && charges[r].held != 0) return;
    if (charges[r].holder == HolderSpy) begin
      if (spy_return_valid) return;
      spy_return_valid = 1'b1;
      spy_return_cells = cell_count_t'(charges[r].cells);
      spy_charged_ref -= charges[r].cells;
      spy_return_count++;
    end else begin
      if (mon_return_valid) return;
      mon_return_valid = 1'b1;
      mon_return_cells = cell_count_t'(charges[r].cells);
      charged -= charges[r].cells;
      return_count++;
    end
    if (mon_return_valid && spy_return_valid) joint_return_count++;
    hold_leak_cells = hold_leak_cells + cell_count_t'(unreached);
    leaked += unreached;
    if (unreached != 0) leak_count++;
    charges[r].active = 0;
  endtask

  // Charges, keep credits, held frees and returns of one cycle
  task automatic drive_monitor_moves();
    int e;
    int r;

    // Charges up to the room, often exactly to it
    if ($urandom_range(99) < 15 && mon_room != '0) begin
      longint total;
      total = ($urandom_range(1) == 1) ? longint'(mon_room) :
          longint'($urandom_range(1, int'(mon_room)));
      if (total > 4 * largest_event() + 1) total = 4 * largest_event() + 1;
      raise_charges(total, total > 1 && $urandom_range(2) == 0);
    end

    // The spy's charge fits in its room less the copies' charges of the cycle
    if ($urandom_range(99) < 8 && longint'(spy_room) > mon_charges_now()) begin
      longint limit;
      longint cells;
      limit = longint'(spy_room) - mon_charges_now();
      cells = ($urandom_range(1) == 1) ? limit : longint'($urandom_range(1, int'(limit)));
      if (cells > 4 * largest_event() + 1) cells = 4 * largest_event() + 1;
      raise_spy_charge(cells);
    end

    // Keep credits move read cells from their class to a charge
    for (int d = 0; d < NumDests; d++) begin
      if ($urandom_range(99) < 25) begin
        e = pick_event(2);
        r = pick_charge(0);
        if (e >= 0 && r >= 0) begin
          int cells;
          cells = $urandom_range(1, events[e].allocated);
          if (cells > charges[r].cells - charges[r].held)
            cells = charges[r].cells - charges[r].held;
          if (cells > int'(MaxFragCells)) cells = MaxFragCells;
          events[e].allocated -= cells;
          used[events[e].cls] -= cells;
          charges[r].held += cells;
          credit_valid[d] = 1'b1;
          credit[d].cls   = class_t'(events[e].cls);
          credit[d].cells = frag_cells_t'(cells);
          credit_count++;
        end
      end
    end

    // Release walks free held cells without a class credit
    for (int f = 0; f < NumFreeSlots; f++) begin
      if (!free_valid[f] && $urandom_range(99) < 50) begin
        r = pick_charge(1);
        if (r >= 0) begin
          charges[r].held--;
          allocated_total--;
          free_valid[f] = 1'b1;
          free[f].held  = 1'b1;
          free[f].cls   = class_t'($urandom_range(NumClasses - 1));
          free[f].addr  = cell_addr_t'($urandom);
          held_free_count++;
        end
      end
    end

    // One return a cycle of each holder, now and then with cells left behind
    // a broken chain
    for (int holder = HolderMonitor; holder <= HolderSpy; holder++) begin
      if ($urandom_range(99) < 12) begin
        r = pick_charge(2, holder);
        if (r >= 0) begin
          return_charge(r, 1'b0);
        end else if ($urandom_range(99) < 10) begin
          r = pick_charge(1, holder);
          if (r >= 0) return_charge(r, 1'b1);
        end
      end
    end
  endtask

  // Drive one cycle of random moves, updating the reference as they are driven
  task automatic drive_moves(bit allow_holds);
    int e;
    int port;
    drive_idle();
    space_state = SpaceUnknown;

    // Open when a flag allows it
    if (allow_holds && ($urandom_range(99) < hold_percent)) begin
      int start;
      start = $urandom_range(NumClasses - 1);
      for (int i = 0; i < NumClasses; i++) begin
        int c;
        c = (start + i) % NumClasses;
        if (admit_ok[c] && event_of(c) > 0) begin
          open_event(c);
          break;
        end
      end
    end
    if (admit_ok == '0) refused_cycles++;

    // Header with its share return
    if ($urandom_range(99) < 60) begin
      e = pick_event(0);
      if (e >= 0) begin
        int grant;
        grant = $urandom_range(events[e].share);
        events[e].unseen -= events[e].share;
        events[e].granted += grant;
        used[events[e].cls] -= events[e].share - grant;
        share_return_valid = 1'b1;
        share_return_cls   = class_t'(events[e].cls);
        share_return_cells = frag_cells_t'(events[e].share - grant);
      end
    end

    // Cells written from the grants
    repeat (2) begin
      e = pick_event(1);
      if (e >= 0) begin
        int cells;
        cells = $urandom_range(1, events[e].granted);
        events[e].granted -= cells;
        events[e].allocated += cells;
        allocated_total += cells;
      end
    end

    // Unused grants at closes, on distinct ports
    port = $urandom_range(NumPorts - 1);
    repeat ($urandom_range(
        NumPorts
    )) begin
      e = pick_event(1);
      if (e >= 0 && $urandom_range(1) == 1) begin
        int unused;
        unused = $urandom_range(events[e].granted);
        if (unused > int'(MaxFragCells)) unused = MaxFragCells;
        events[e].granted -= unused;
        used[events[e].cls] -= unused;
        close_valid[port] = 1'b1;
        close[port].cls = class_t'(events[e].cls);
        close[port].unused_grant = frag_cells_t'(unused);
        close[port].handle = handle_t'(e);
      end
      port = (port + 1) % NumPorts;
    end

    // Commits with the unseen shares
    for (int s = 0; s < NumCommitSlots; s++) begin
      if ($urandom_range(99) < 8) begin
        e = pick_event(3);
        if (e >= 0) begin
          events[e].committed = 1;
          if (events[e].unseen > 0) begin
            unseen_return_valid[s] = 1'b1;
            unseen_return_cls[s]   = class_t'(events[e].cls);
            unseen_return_cells[s] = cell_count_t'(events[e].unseen);
            used[events[e].cls] -= events[e].unseen;
            events[e].unseen = 0;
          end
        end
      end
    end

    // Cell frees
    for (int f = 0; f < NumFreeSlots; f++) begin
      if ($urandom_range(99) < 70) begin
        e = pick_event(2);
        if (e >= 0) begin
          events[e].allocated--;
          allocated_total--;
          used[events[e].cls]--;
          free_valid[f] = 1'b1;
          free[f].cls   = class_t'(events[e].cls);
          free[f].addr  = cell_addr_t'($urandom);
        end
      end
    end

    if (charges_on) drive_monitor_moves();

    // Retire finished events and release their handles
    e = pick_event(4);
    if (e >= 0) begin
      events[e].active = 0;
      table_release = 1'($urandom_range(1));
    end
  endtask

  // Wait for the cell count to settle, then step one cycle
  // The table holds in the cycle after it decides an open
  task automatic step();
    @(posedge clk);
    allocated_cells <= cell_count_t'(allocated_total);
    last_admit_ok = admit_ok;
    cycle++;
    @(negedge clk);
    hold_valid = decided_valid;
    hold_cls = decided_cls;
    decided_valid = 1'b0;
  endtask

  // Let the pipeline settle, compare exactly, then check the wake-up of one return
  task automatic quiet_check(string where);
    wake_count_t count_before;
    int waited;
    int e;
    drive_idle();
    repeat (QuietCycles) begin
      step();
      check_safety();
    end
    check_exact(where);
    check_room(where);

    // One return must be visible at the flags when the release count moves
    e = pick_event(2);
    if (e < 0) return;
    count_before = release_count;
    events[e].allocated--;
    allocated_total--;
    used[events[e].cls]--;
    free_valid[0] = 1'b1;
    free[0].cls   = class_t'(events[e].cls);
    step();
    drive_idle();
    waited = 0;
    while (release_count == count_before && waited < WakeLimit) begin
      step();
      waited++;
    end
    wake_checks++;
    if (release_count == count_before) fail($sformatf("%s: release count did not move", where));
    else check_exact({where, " at wake-up"}, 0);
  endtask

  // Run one phase of random traffic with settled checks in between
  task automatic run_phase(string name, int cycles);
    for (int i = 0; i < cycles; i++) begin
      drive_moves(1);
      step();
      check_safety();
      if (i % 300 == 299) quiet_check(name);
    end
  endtask

  // Fill the buffer with holds alone, comparing the settled flags after each
  task automatic fill_check(string where);
    for (int i = 0; i < MaxEvents; i++) begin
      int start;
      int chosen;
      start  = $urandom_range(NumClasses - 1);
      chosen = -1;
      for (int k = 0; k < NumClasses; k++) begin
        if (admit_ok[(start+k)%NumClasses] && event_of((start + k) % NumClasses) > 0) begin
          chosen = (start + k) % NumClasses;
          break;
        end
      end
      if (chosen < 0) break;
      drive_idle();
      open_event(chosen);
      step();
      drive_idle();
      repeat (QuietCycles) begin
        step();
        check_safety();
      end
      check_exact({where, " fill"});
    end
  endtask

  // Hold events of class 1 until the shared use after one more event is
  // alpha times the free shared cells, give or take one cell
  task automatic threshold_boundary(int signed alpha);
    int event_cells;
    int held;
    int after;
    int free_target;
    event_cells = 4;
    held = (alpha >= 0) ? (2 << alpha) - 1 : 1;
    after = (held + 1) * event_cells;
    free_target = (alpha >= 0) ? (after >> alpha) : (after << -alpha);
    for (int offset = -1; offset <= 1; offset++) begin
      reinitialize();
      cfg = '0;
      cfg.port_enable = '1;
      for (int c = 0; c < NumClasses; c++) begin
        cfg.cls[c].frag_max_cells = frag_cells_t'(1);
        cfg.cls[c].expected = port_mask_t'(1);
        cfg.cls[c].alpha_log2 = 3'(alpha);
      end
      cfg.cls[1].expected = port_mask_t'(4'hF);
      cfg.cls[0].reserved_cells = cell_count_t'(NumCells - held * event_cells - free_target -
                                                offset);
      derive_config();
      repeat (QuietCycles) step();
      for (int i = 0; i < held; i++) begin
        if (admit_ok[1] !== 1'b1) step();
        if (admit_ok[1] !== 1'b1) begin
          fail($sformatf("boundary alpha 2^%0d: event %0d refused", alpha, i));
        end
        open_event(1);
        step();
        drive_idle();
        repeat (QuietCycles) step();
      end
      check_exact($sformatf("boundary alpha 2^%0d offset %0d", alpha, offset));
      if (admit_ok[1] !== (offset > 0)) begin
        fail($sformatf("boundary alpha 2^%0d offset %0d: admit %b", alpha, offset, admit_ok[1]));
      end
    end
  endtask

  // Hold events of a lossless class with a small shared pool until admission
  // stops, and compare the reservable count with a BUSY level of one maximum
  // event after each: the count must fall below the level exactly when an
  // event of the level no longer fits
  task automatic busy_level_boundary(int signed alpha);
    int level;
    int opened;
    int base;
    bit refused;
    level = 8;
    base  = (alpha < 0) ? (2 * level) << -alpha : 3 * level;
    for (int pool = base; pool < base + 2 * level; pool++) begin
      reinitialize();
      cfg = '0;
      cfg.port_enable = '1;
      for (int c = 0; c < NumClasses; c++) begin
        cfg.cls[c].frag_max_cells = frag_cells_t'(1);
        cfg.cls[c].expected = port_mask_t'(1);
        cfg.cls[c].alpha_log2 = 3'(alpha);
      end
      cfg.cls[0].lossless = 1'b1;
      cfg.cls[0].expected = port_mask_t'(4'hF);
      cfg.cls[0].frag_max_cells = frag_cells_t'(level / 4);
      cfg.cls[1].reserved_cells = cell_count_t'(NumCells - level - pool);
      derive_config();
      repeat (QuietCycles) step();
      opened  = 0;
      refused = 0;
      for (int i = 0; i < 16; i++) begin
        string where;
        where = $sformatf("BUSY level alpha 2^%0d pool %0d after %0d events", alpha, pool, opened);
        check_exact(where);
        exact_checks++;
        if ((longint'(reservable[0]) < level) != !fits_event(0, level)) begin
          fail($sformatf(
               "%s: reservable %0d against a level of %0d, an event of the level %s",
               where,
               reservable[0],
               level,
               fits_event(
                   0, level
               ) ? "fits" : "does not fit"
               ));
        end
        if (admit_ok[0] !== 1'b1) begin
          refused = 1;
          break;
        end
        open_event(0);
        opened++;
        step();
        drive_idle();
        repeat (QuietCycles) step();
      end
      if (opened < 2 || !refused) begin
        fail($sformatf(
             "alpha 2^%0d pool %0d: %0d events opened, refused %b", alpha, pool, opened, refused));
      end
    end
  endtask

  // A settle that ends on a real shortage must still move the release count,
  // because a port may hold a retry taken while admission waited
  task automatic settle_end_shortage_check();
    wake_count_t count_in_wait;
    int waited;
    reinitialize();
    large_event_config();
    repeat (QuietCycles) step();
    for (int i = 0; i < MaxEvents && admit_ok != '0; i++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (admit_ok[c]) begin
          open_event(c);
          break;
        end
      end
      step();
      drive_idle();
      repeat (QuietCycles) step();
    end
    check_exact("buffer held before a configuration change");
    cfg.cls[2].alpha_log2 = 3'd2;
    derive_config();
    step();
    count_in_wait = release_count;
    waited = 0;
    while (admit_wait != '0 && waited < 4 * WakeLimit) begin
      if (admit_wait != '1)
        fail($sformatf("settle with the buffer held: wait flags %b", admit_wait));
      count_in_wait = release_count;
      step();
      waited++;
    end
    if (waited == 0 || admit_wait != '0) begin
      fail($sformatf("settle with the buffer held: waited %0d cycles", waited));
    end
    if (admit_ok != '0) fail("settle with the buffer held: admitted after the settle time");
    waited = 0;
    while (release_count == count_in_wait && waited < WakeLimit) begin
      step();
      waited++;
    end
    wake_checks++;
    if (release_count == count_in_wait) fail("settle with the buffer held: release count stayed");
    else
      $display(
          "tb_evb_admit: wait ended on a shortage, release count moved after %0d cycles", waited
      );
    repeat (QuietCycles) step();
    check_exact("after a settle with the buffer held");
  endtask

  // Drop every event and reinitialize the ledgers, as after a leak
  task automatic reinitialize();
    drive_idle();
    step();
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    repeat (QuietCycles) step();
  endtask

  // Reset forgets every release, so the count starts again from zero
  task automatic check_release_count_cleared(string where);
    wake_count_t expected;
    expected = '0;
    exact_checks++;
    if (release_count !== expected) begin
      fail($sformatf("%s: release count %0d, expected %0d", where, release_count, expected));
    end
  endtask

  // Wait out the settle time; once admission is back, the release count must
  // differ from its value in the last refused cycle, or a port that took a
  // retry then would wait forever. While admission is off for the settle time
  // or a charge in flight, every class must be flagged as waiting, and after a
  // reinit none.
  task automatic settle_wake_check(string where, bit expect_wait);
    wake_count_t refused_count;
    int waited;
    int wait_cycles;
    drive_idle();
    waited = 0;
    while (admit_ok != '0 && waited < WakeLimit) begin
      step();
      waited++;
    end
    if (admit_ok != '0) begin
      fail($sformatf("%s: admission stayed on", where));
      return;
    end
    refused_count = release_count;
    waited = 0;
    wait_cycles = 0;
    while (admit_ok == '0 && waited < 4 * WakeLimit) begin
      refused_count = release_count;
      if (admit_wait != (expect_wait ? '1 : '0)) begin
        fail($sformatf("%s: admission off with wait flags %b", where, admit_wait));
      end
      if (admit_wait != '0) wait_cycles++;
      step();
      waited++;
    end
    if (expect_wait && wait_cycles == 0) fail($sformatf("%s: no cycle of waiting seen", where));
    if (admit_ok == '0) begin
      fail($sformatf("%s: admission did not come back", where));
      return;
    end
    waited = 0;
    while (release_count == refused_count && waited < WakeLimit) begin
      step();
      waited++;
    end
    wake_checks++;
    if (release_count == refused_count) begin
      fail($sformatf(
           "%s: admission came back and the release count stayed at %0d", where, refused_count));
    end else begin
      $display("tb_evb_admit: %s: release count moved %0d cycles after admission came back", where,
               waited);
    end
  endtask

  // One class size for every class, large enough to fill the buffer quickly
  task automatic large_event_config();
    cfg = '0;
    cfg.port_enable = '1;
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].expected = '1;
      cfg.cls[c].alpha_log2 = 3'd3;
      cfg.cls[c].frag_max_cells = frag_cells_t'((NumCells / (NumPorts * 4) < MaxFragCells) ?
                                                NumCells / (NumPorts * 4) : MaxFragCells);
    end
    derive_config();
  endtask

  // Let every move settle, then compare the flags and the rooms
  // The settled checks run in one process that serves every caller. Built
  // inline at each of the many call sites, they made the compiled model
  // several times larger and slower to build.
  event  settle_start;
  event  settle_end;
  string settle_where;

  task automatic settle(string where);
    settle_where = where;
    ->settle_start;
    @(settle_end);
  endtask

  initial begin : settle_service
    forever begin
      @(settle_start);
      $display("tb_evb_admit: %0t: settling %s", $time, settle_where);
      drive_idle();
      repeat (QuietCycles) begin
        step();
        check_safety();
      end
      check_exact(settle_where);
      check_room(settle_where);
      ->settle_end;
    end
  end

  // One cycle of charges alone, given per slot
  task automatic charge_cycle(longint first, longint second);
    drive_idle();
    for (int s = 0; s < NumCommitSlots; s++) begin
      int r;
      longint cells;
      cells = (s == 0) ? first : second;
      if (cells <= 0) continue;
      r = free_charge_slot();
      charges[r].active = 1;
      charges[r].holder = HolderMonitor;
      charges[r].cells = int'(cells);
      charges[r].held = 0;
      charged += cells;
      charge_count++;
      mon_charge_valid[s] = 1'b1;
      mon_charge_cells[s] = cell_count_t'(cells);
    end
    step();
    check_safety();
    drive_idle();
  endtask

  // Return the first charge of the given size
  task automatic return_cycle(longint cells, int holder = HolderMonitor);
    drive_idle();
    for (int r = 0; r < MaxCharges; r++) begin
      if (charges[r].active && charges[r].holder == holder && charges[r].cells == cells) begin
        return_charge(r, 1'b0);
        break;
      end
    end
    step();
    check_safety();
    drive_idle();
  endtask

  // Small events of every class and a cap well below the pool; the lossless
  // class keeps alpha 1, so its headroom term stays above the pool term
  task automatic monitor_config(longint cap);
    cfg = '0;
    cfg.port_enable = '1;
    cfg.mon_cells = cell_count_t'(cap);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].lossless = (c == 0);
      cfg.cls[c].expected = port_mask_t'(1);
      cfg.cls[c].frag_max_cells = frag_cells_t'(c + 1);
      cfg.cls[c].alpha_log2 = (c == 0) ? 3'd0 : 3'd3;
    end
    derive_config();
  endtask

  // Directed cases of the charges, credits and held frees
  task automatic monitor_cases();
    longint cap;
    int e;
    $display("tb_evb_admit: monitoring charges");
    charges_on = 0;
    cap = NumCells / 8;

    // The cap alone limits the room while the pool is large
    reinitialize();
    monitor_config(cap);
    repeat (QuietCycles) step();
    settle("cap only");
    expect_room(cap, "cap only");
    charge_cycle(30, 0);
    if (longint'(mon_room) > cap - 30) fail("room not lowered in the cycle after a charge");
    settle("one charge");
    expect_room(cap - 30, "one charge");
    charge_cycle(25, cap - 55);
    if (mon_room != '0) fail("room above zero in the cycle after the cap was filled");
    settle("cap exactly full");
    expect_room(0, "cap exactly full");
    if (longint'(mon_charged) != cap)
      fail($sformatf("MON_CHARGED %0d with the cap full", mon_charged));
    return_cycle(25);
    settle("after a return");
    expect_room(25, "after a return");

    // Charges count against the pool for admission and BUSY
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (admit_ok[c]) begin
          drive_idle();
          open_event(c);
          step();
          break;
        end
      end
    end
    settle("events held beside the charges");

    // A keep credit returns cells to its class; a held free returns none
    e = -1;
    for (int i = 0; i < MaxEvents; i++) if (events[i].active && e < 0) e = i;
    if (e >= 0) begin
      drive_idle();
      events[e].unseen -= 1;
      events[e].allocated += 1;
      allocated_total += 1;
      used[events[e].cls] -= 1;
      credit_valid[2] = 1'b1;
      credit[2].cls   = class_t'(events[e].cls);
      credit[2].cells = frag_cells_t'(1);
      credit_count++;
      step();
      settle("keep credit");
      drive_idle();
      free_valid[1] = 1'b1;
      free[1].held  = 1'b1;
      free[1].cls   = class_t'(events[e].cls);
      held_free_count++;
      step();
      settle("held free");
    end

    // Reinit clears the charge
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    if (mon_charged != '0) fail($sformatf("MON_CHARGED %0d after a reinit", mon_charged));
    settle("after reinit");
    expect_room(cap, "after reinit");

    // Cells behind a broken chain leave the cap but stay out of the pool
    // until the reinit
    begin
      cell_count_t reservable_before;
      reservable_before = reservable[0];
      charge_cycle(40, 0);
      for (int r = 0; r < MaxCharges; r++) if (charges[r].active) charges[r].held = 12;
      allocated_total += 12;
      drive_idle();
      for (int r = 0; r < MaxCharges; r++) if (charges[r].active) return_charge(r, 1'b1);
      step();
      settle("cells left behind a broken chain");
      expect_room(cap, "cells left behind a broken chain");
      if (mon_charged != '0) fail($sformatf("MON_CHARGED %0d after a whole return", mon_charged));
      if (longint'(reservable_before) - longint'(reservable[0]) != 12) begin
        fail($sformatf(
             "reservable %0d before the leak and %0d after it", reservable_before, reservable[0]));
      end
      reinit = 1'b1;
      step();
      reinit = 1'b0;
      clear_reference();
      settle("after the leak reinit");
      expect_room(cap, "after the leak reinit");
      if (reservable[0] != reservable_before) begin
        fail($sformatf(
             "reservable %0d after the leak reinit, %0d before the leak",
             reservable[0],
             reservable_before
             ));
      end
    end

    // The pool limits the room once the cap is the whole buffer
    monitor_config(NumCells);
    repeat (QuietCycles) step();
    settle("cap of the whole buffer");
    charge_cycle(NumCells / 4, NumCells / 8);
    settle("large charges");
    fill_check("large charges");
    settle("pool held");

    // No shared cells, no room
    reinitialize();
    random_config(2, 0);
    cfg.mon_cells = cell_count_t'(NumCells);
    derive_config();
    repeat (QuietCycles) step();
    settle("class reserving the whole buffer");
    expect_room(0, "class reserving the whole buffer");

    // An invalid configuration gives no room
    monitor_config(NumCells + 1);
    repeat (QuietCycles) step();
    settle("cap above the buffer");
    expect_room(0, "cap above the buffer");

    // A charge of the whole room meets the open decided in the cycle before,
    // which holds in the cycle of the charge, and the open decided in its
    // own cycle on flags that did not know the charge
    for (int round = 0; round < 4; round++) begin
      reinitialize();
      large_event_config();
      cfg.mon_cells = cell_count_t'(NumCells);
      repeat (QuietCycles) step();
      settle($sformatf("race round %0d", round));
      for (int i = 0; i < round; i++) begin
        drive_idle();
        open_event(i % NumClasses);
        step();
        settle($sformatf("race round %0d, event %0d held", round, i));
      end
      for (int k = 0; k < 2; k++) begin
        drive_idle();
        for (int c = 0; c < NumClasses; c++) begin
          if (admit_ok[c]) begin
            open_event(c);
            break;
          end
        end
        if (k == 1 && mon_room != '0) raise_charges(longint'(mon_room), round % 2);
        step();
        check_safety();
      end
      settle($sformatf("race round %0d after the race", round));
    end

    // Admission through the pool stops while a charge is in flight and
    // comes back with a release
    reinitialize();
    large_event_config();
    cfg.mon_cells = cell_count_t'(cap);
    repeat (QuietCycles) step();
    settle("before a charge");
    if (admit_ok == '0) fail("no admission before a charge");
    charge_cycle(1, 0);
    settle_wake_check("charge in flight", 1);
    settle("after the charge settled");
  endtask

  // Small events of every class, with the caps of the monitor and the spy
  task automatic spy_config(longint mon_cap, longint spy_cap);
    monitor_config(mon_cap);
    cfg.spy_cells = cell_count_t'(spy_cap);
    derive_config();
  endtask

  // One cycle of charges of both holders, given per slot and for the spy, at
  // a settled point. The rooms of the next cycle must take out every charge of
  // this one, whichever holder raised it.
  task automatic charge_both(longint first, longint second, longint spy, string where);
    longint total;
    longint room_before;
    longint spy_before;
    drive_idle();
    for (int s = 0; s < NumCommitSlots; s++) begin
      int r;
      longint cells;
      cells = (s == 0) ? first : second;
      if (cells <= 0) continue;
      r = free_charge_slot();
      charges[r].active = 1;
      charges[r].holder = HolderMonitor;
      charges[r].cells = int'(cells);
      charges[r].held = 0;
      charged += cells;
      charge_count++;
      mon_charge_valid[s] = 1'b1;
      mon_charge_cells[s] = cell_count_t'(cells);
    end
    raise_spy_charge(spy);
    total = first + second + spy;
    room_before = longint'(mon_room);
    spy_before = longint'(spy_room);
    if (first + second > room_before) fail($sformatf("%s: copies' charges beyond the room", where));
    if (spy > 0 && total > spy_before) fail($sformatf("%s: spy charge beyond its room", where));
    step();
    check_safety();
    drive_idle();
    spy_room_checks++;
    if (longint'(mon_room) > max0(room_before - total)) begin
      fail($sformatf(
           "%s: room %0d after charges of %0d from a room of %0d",
           where,
           mon_room,
           total,
           room_before
           ));
    end
    if (longint'(spy_room) > max0(spy_before - total)) begin
      fail($sformatf(
           "%s: spy room %0d after charges of %0d from a room of %0d",
           where,
           spy_room,
           total,
           spy_before
           ));
    end
  endtask

  // Return one charge of each holder in the same cycle, the cells left behind
  // by both walks counted once
  task automatic return_both(longint mon_cells, longint spy_cells, bit leave_unreached);
    int mon_index;
    int spy_index;
    drive_idle();
    mon_index = -1;
    spy_index = -1;
    for (int r = 0; r < MaxCharges; r++) begin
      if (!charges[r].active) continue;
      if (charges[r].holder == HolderMonitor && charges[r].cells == mon_cells && mon_index < 0)
        mon_index = r;
      if (charges[r].holder == HolderSpy && charges[r].cells == spy_cells && spy_index < 0)
        spy_index = r;
    end
    if (mon_index < 0 || spy_index < 0) begin
      fail($sformatf("no charges of %0d and %0d to return", mon_cells, spy_cells));
      return;
    end
    return_charge(mon_index, leave_unreached);
    return_charge(spy_index, leave_unreached);
    if (!(mon_return_valid && spy_return_valid)) fail("returns of both holders not driven");
    step();
    check_safety();
    drive_idle();
  endtask

  // Directed cases of the spy's charges beside the monitor's
  task automatic spy_cases();
    longint cap;
    longint spy_cap;
    longint room_before;
    longint cells;
    longint level;
    longint slack;
    cell_count_t reservable_before;
    int index;
    $display("tb_evb_admit: spy charges");
    charges_on = 0;
    cap = NumCells / 8;
    spy_cap = NumCells / 16;

    // The spy's cap bounds its room while the pool is large, apart from the
    // monitor's cap
    reinitialize();
    spy_config(cap, spy_cap);
    repeat (QuietCycles) step();
    settle("spy cap only");
    expect_room(cap, "spy cap only");
    expect_spy_room(spy_cap, "spy cap only");
    expect_spy_room(expected_spy_room(), "spy cap only");

    // A charge within the cap fits and leaves the rest of the cap
    charge_both(0, 0, spy_cap - 10, "spy charge below the cap");
    settle("spy charge below the cap");
    expect_spy_room(10, "spy charge below the cap");
    expect_room(cap, "spy charge below the cap");

    // A charge of the rest fills the cap, after which nothing fits
    charge_both(0, 0, 10, "spy cap filled");
    settle("spy cap exactly full");
    expect_spy_room(0, "spy cap exactly full");
    expect_room(cap, "spy cap exactly full");
    if (longint'(spy_charged) != spy_cap) begin
      fail($sformatf("SPY_CHARGED %0d with the cap full", spy_charged));
    end

    // Charges of both copy slots and the spy in one cycle, the spy's judged
    // with the copies'
    return_cycle(spy_cap - 10, HolderSpy);
    settle("spy charge returned");
    expect_spy_room(spy_cap - 10, "spy charge returned");
    charge_both(12, 7, spy_cap - 29, "charges of both holders in one cycle");
    settle("charges of both holders in one cycle");
    expect_room(cap - 19, "charges of both holders in one cycle");
    expect_spy_room(19, "charges of both holders in one cycle");

    // Returns of both holders in one cycle
    return_both(12, spy_cap - 29, 1'b0);
    settle("returns of both holders in one cycle");
    expect_room(cap - 7, "returns of both holders in one cycle");
    expect_spy_room(spy_cap - 10, "returns of both holders in one cycle");

    // The reinit clears both accounts
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    if (mon_charged != '0 || spy_charged != '0) begin
      fail($sformatf("MON_CHARGED %0d and SPY_CHARGED %0d after a reinit", mon_charged, spy_charged
           ));
    end
    settle("spy after reinit");
    expect_room(cap, "spy after reinit");
    expect_spy_room(spy_cap, "spy after reinit");

    // A spy charge returns whole with cells left behind a broken chain, and
    // the cells stay out of the pool until the reinit
    reservable_before = reservable[0];
    charge_both(0, 0, 40, "spy charge before a leak");
    index = pick_charge(2, HolderSpy);
    charges[index].held = 12;
    allocated_total += 12;
    drive_idle();
    return_charge(index, 1'b1);
    step();
    settle("spy charge returned with a leak");
    expect_spy_room(spy_cap, "spy charge returned with a leak");
    if (longint'(reservable_before) - longint'(reservable[0]) != 12) begin
      fail($sformatf(
           "reservable %0d before the spy's leak and %0d after it", reservable_before, reservable[0]
           ));
    end
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    settle("after the spy's leak reinit");
    if (reservable[0] != reservable_before) fail("reservable not back after the spy's leak");

    // With both caps the whole buffer both rooms are the pool term
    spy_config(NumCells, NumCells);
    repeat (QuietCycles) step();
    settle("pool-bound rooms");
    room_before = longint'(mon_room);
    expect_room(expected_room(), "pool-bound rooms");
    expect_spy_room(expected_spy_room(), "pool-bound rooms");
    expect_spy_room(room_before, "pool-bound rooms");
    if (room_before != free_shared() - 2 * largest_event()) fail("setup: rooms not pool-bound");

    // The unreached cells of one walk that returns both charges count once
    charge_both(50, 0, 50, "charges of one event by both holders");
    index = pick_charge(2, HolderMonitor);
    charges[index].held = 20;
    allocated_total += 20;
    return_both(50, 50, 1'b1);
    if (leaked != 20) fail("setup: leak of both returns");
    settle("leak with both returns");
    expect_room(room_before - 20, "leak with both returns");
    expect_spy_room(room_before - 20, "leak with both returns");
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    settle("after the leak of both returns");
    expect_room(room_before, "after the leak of both returns");
    expect_spy_room(room_before, "after the leak of both returns");

    // A spy charge of the whole pool room leaves no room to either holder
    cells = longint'(spy_room);
    charge_both(0, 0, cells, "spy charge of the pool room");
    settle("spy charge of the pool room");
    expect_room(0, "spy charge of the pool room");
    expect_spy_room(0, "spy charge of the pool room");
    return_cycle(cells, HolderSpy);
    settle("spy charge of the pool room returned");
    expect_spy_room(room_before, "spy charge of the pool room returned");

    // Copies and the spy share the pool room in one cycle
    cells = longint'(mon_room) / 3;
    charge_both(cells, 0, longint'(spy_room) - cells, "copy and spy sharing the pool room");
    settle("copy and spy sharing the pool room");
    expect_room(0, "copy and spy sharing the pool room");
    expect_spy_room(0, "copy and spy sharing the pool room");
    return_both(cells, room_before - cells, 1'b0);
    settle("pool room shared and returned");
    expect_room(room_before, "pool room shared and returned");
    expect_spy_room(room_before, "pool room shared and returned");

    // A class that reserves the whole buffer leaves the spy no room
    reinitialize();
    random_config(2, 0);
    cfg.spy_cells = cell_count_t'(NumCells);
    derive_config();
    repeat (QuietCycles) step();
    settle("spy with a class reserving the whole buffer");
    expect_spy_room(0, "spy with a class reserving the whole buffer");

    // A spy cap above the buffer makes the configuration invalid
    spy_config(cap, NumCells + 1);
    repeat (QuietCycles) step();
    settle("spy cap above the buffer");
    if (!cfg.invalid) fail("setup: spy cap above the buffer is valid");
    expect_room(0, "spy cap above the buffer");
    expect_spy_room(0, "spy cap above the buffer");

    // The headroom term bounds the spy's room as it bounds the monitor's
    reinitialize();
    headroom_config(NumCells, NumCells);
    level = NumCells / 2;
    set_levels(level, level + 2 * event_of(1));
    settle("spy headroom start");
    slack = ideal_reservable(0) - level;
    if (slack >= free_shared() - 2 * largest_event()) fail("setup: spy room not headroom-bound");
    expect_spy_room(slack, "spy headroom start");
    expect_spy_room(expected_spy_room(), "spy headroom start");
    expect_room(slack, "spy headroom start");
    charge_both(0, 0, slack, "spy charge of the headroom");
    settle("spy charge of the headroom");
    if (longint'(reservable[0]) != level) begin
      fail($sformatf(
           "reservable %0d after the spy took the headroom, level %0d", reservable[0], level));
    end
    expect_room(0, "spy charge of the headroom");
    expect_spy_room(0, "spy charge of the headroom");
    return_cycle(slack, HolderSpy);
    settle("spy headroom returned");
    expect_spy_room(slack, "spy headroom returned");

    // Copies and the spy share the headroom in one cycle
    cells = slack / 4;
    charge_both(cells, 0, slack - cells, "copy and spy sharing the headroom");
    settle("copy and spy sharing the headroom");
    if (longint'(reservable[0]) != level) begin
      fail($sformatf(
           "reservable %0d after copy and spy took the headroom, level %0d", reservable[0], level));
    end
    expect_room(0, "copy and spy sharing the headroom");
    expect_spy_room(0, "copy and spy sharing the headroom");

    // A spy charge closes the pool path of admission until stage 4 sees it
    reinitialize();
    large_event_config();
    cfg.spy_cells = cell_count_t'(cap);
    repeat (QuietCycles) step();
    settle("before a spy charge");
    if (admit_ok == '0) fail("no admission before a spy charge");
    charge_both(0, 0, 1, "spy charge in flight");
    settle_wake_check("spy charge in flight", 1);
    settle("after the spy charge settled");

    // A spy charge of its whole room, alone or beside a copy's, meets the
    // open that holds in its cycle and the open decided in it
    for (int round = 0; round < 4; round++) begin
      reinitialize();
      large_event_config();
      cfg.mon_cells = cell_count_t'(NumCells);
      cfg.spy_cells = cell_count_t'(NumCells);
      repeat (QuietCycles) step();
      settle($sformatf("spy race round %0d", round));
      for (int i = 0; i < round; i++) begin
        drive_idle();
        open_event(i % NumClasses);
        step();
        settle($sformatf("spy race round %0d, event %0d held", round, i));
      end
      for (int k = 0; k < 2; k++) begin
        drive_idle();
        for (int c = 0; c < NumClasses; c++) begin
          if (admit_ok[c]) begin
            open_event(c);
            break;
          end
        end
        if (k == 1 && spy_room != '0) begin
          if (round % 2 == 1) raise_charges(longint'(mon_room) / 2, 1'b0);
          raise_spy_charge(longint'(spy_room) - mon_charges_now());
        end
        step();
        check_safety();
      end
      settle($sformatf("spy race round %0d after the race", round));
    end
    charges_on = 1;
  endtask

  // Hold one event of class c and let it reach every output
  task automatic hold_and_wait(int c);
    drive_idle();
    open_event(c);
    step();
    drive_idle();
    repeat (QuietCycles) begin
      step();
      check_safety();
    end
  endtask

  // Commit one uncommitted event of class c, returning its whole share
  task automatic release_event(int c);
    drive_idle();
    for (int e = 0; e < MaxEvents; e++) begin
      if (events[e].active && !events[e].committed && events[e].cls == c &&
          events[e].unseen == int'(event_of(
              c
          ))) begin
        events[e].committed = 1;
        unseen_return_valid[0] = 1'b1;
        unseen_return_cls[0] = class_t'(c);
        unseen_return_cells[0] = cell_count_t'(events[e].unseen);
        used[c] -= events[e].unseen;
        events[e].unseen = 0;
        break;
      end
    end
    step();
    check_safety();
    drive_idle();
  endtask

  // Charge, then return the charge whole with some of its cells leaked
  task automatic leak_cycle(longint cells, int unreached);
    charge_cycle(cells, 0);
    for (int r = 0; r < MaxCharges; r++) begin
      if (charges[r].active && charges[r].cells == cells && charges[r].held == 0) begin
        charges[r].held = unreached;
        allocated_total += unreached;
        drive_idle();
        return_charge(r, 1'b1);
        break;
      end
    end
    step();
    check_safety();
    drive_idle();
  endtask

  // Set the BUSY space level and XON
  task automatic set_levels(longint level, longint xon);
    cfg.xoff_cells = cell_count_t'(level / 2);
    cfg.headroom_cells = cell_count_t'(level - level / 2);
    cfg.xon_cells = cell_count_t'(xon);
    derive_config();
    repeat (QuietCycles) step();
  endtask

  // Random traffic with the charge rooms open for most cycles: no BUSY levels, small events, so
  // that many charges of both holders fit under caps of a quarter of the buffer, and holds at a
  // rate that leaves the shared pool far from full. The sweep above spends most cycles with no
  // room.
  task automatic monitor_traffic(int cycles);
    int charges_before;
    int returns_before;
    $display("tb_evb_admit: monitoring traffic");
    charges_on = 1;
    charges_before = charge_count;
    returns_before = return_count;
    reinitialize();
    random_config(0, 0);
    cfg.xoff_cells = '0;
    cfg.headroom_cells = '0;
    cfg.xon_cells = '0;
    cfg.mon_cells = cell_count_t'(NumCells / 4);
    cfg.spy_cells = cell_count_t'(NumCells / 4);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].frag_max_cells = frag_cells_t'($urandom_range(4, 1));
    end
    derive_config();
    hold_percent = 30;
    repeat (QuietCycles) step();
    run_phase("monitoring traffic", cycles);
    $display("tb_evb_admit: monitoring traffic: %0d charges, %0d returns in %0d cycles",
             charge_count - charges_before, return_count - returns_before, cycles);
    $display(
        "tb_evb_admit: spy traffic: %0d charges, %0d returns, %0d beside copies, %0d returns with a copy's",
        spy_charge_count, spy_return_count, joint_charge_count, joint_return_count);
  endtask

  // One lossless class that BUSY watches, a lossy class of large events that
  // fills the pool, and a lossless class with no enabled port. Class 0
  // reserves two events of class 1.
  task automatic headroom_config(longint mon_cap, longint spy_cap);
    cfg = '0;
    cfg.port_enable = '1;
    cfg.port_enable[NumPorts-1] = 1'b0;
    cfg.mon_cells = cell_count_t'(mon_cap);
    cfg.spy_cells = cell_count_t'(spy_cap);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].expected = port_mask_t'(1);
      cfg.cls[c].frag_max_cells = frag_cells_t'(1);
    end
    cfg.cls[0].lossless = 1'b1;
    cfg.cls[0].expected = '1;
    cfg.cls[1].expected = '1;
    cfg.cls[1].alpha_log2 = 3'd3;
    cfg.cls[1].frag_max_cells = frag_cells_t'(NumCells / (NumPorts * 64));
    cfg.cls[3].lossless = 1'b1;
    cfg.cls[3].expected = '0;
    cfg.cls[3].expected[NumPorts-1] = 1'b1;
    derive_config();
    cfg.cls[0].reserved_cells = cell_count_t'(2 * event_of(1));
    derive_config();
  endtask

  // Directed cases of the headroom term and the leaked cells
  task automatic headroom_cases();
    longint event_1;
    longint level;
    longint slack;
    longint room_before;
    longint k;
    $display("tb_evb_admit: headroom and leaked cells");
    charges_on = 0;

    // A lossless class near the BUSY level: the room is its slack, then zero,
    // held at zero while cause 0 stays up, and back once XON is passed. Class
    // 0 reserves two events of class 1, so the lossy class 1 and the lossless
    // class 3 with no enabled port fall below the level first and do not
    // limit the room.
    reinitialize();
    headroom_config(NumCells, 0);
    event_1 = event_of(1);
    level   = NumCells / 2;
    set_levels(level, level + 2 * event_1);
    settle("headroom start");
    expect_room(expected_room(), "headroom start");
    expect_room(ideal_reservable(0) - level, "headroom start, slack of class 0");

    while (ideal_reservable(
        0
    ) - level >= event_1) begin
      if (admit_ok[1] !== 1'b1) begin
        fail("class 1 refused while filling toward the level");
        break;
      end
      hold_and_wait(1);
    end
    settle("just above the level");
    slack = ideal_reservable(0) - level;
    if (slack <= 0 || ideal_reservable(1) >= level || ideal_reservable(3) >= level) begin
      fail($sformatf(
           "setup: slack %0d, class 1 %0d, class 3 %0d",
           slack,
           ideal_reservable(
               1
           ),
           ideal_reservable(
               3
           )
           ));
    end
    expect_room(slack, "just above the level");
    expect_room(expected_room(), "just above the level");

    hold_and_wait(1);
    settle("below the level");
    if (space_state != SpaceBusy) fail("class 0 not below the level");
    if (longint'(reservable[0]) >= level) fail("reservable of class 0 not below the level");
    expect_room(0, "below the level");

    release_event(1);
    settle("between the level and XON");
    if (ideal_reservable(0) <= level || space_state != SpaceBusy) begin
      fail($sformatf("setup: class 0 at %0d in the XON band", ideal_reservable(0)));
    end
    expect_room(0, "between the level and XON");

    repeat (3) release_event(1);
    settle("above XON");
    if (space_state != SpaceClear) fail("cause 0 not released above XON");
    expect_room(ideal_reservable(0) - level, "above XON");
    expect_room(expected_room(), "above XON");

    // A charge of the whole room leaves class 0 exactly at the level
    charge_cycle(longint'(mon_room), 0);
    settle("whole room charged");
    if (longint'(reservable[0]) != level) begin
      fail($sformatf("reservable %0d after the whole room, level %0d", reservable[0], level));
    end
    expect_room(0, "whole room charged");

    // Alpha 8: a charge takes eight times its size from the threshold room,
    // so the room is an eighth of the slack
    reinitialize();
    cfg = '0;
    cfg.port_enable = '1;
    cfg.mon_cells = cell_count_t'(NumCells);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.cls[c].expected = port_mask_t'(1);
      cfg.cls[c].frag_max_cells = frag_cells_t'(1);
    end
    cfg.cls[0].lossless = 1'b1;
    cfg.cls[0].expected = '1;
    cfg.cls[0].alpha_log2 = 3'd3;
    cfg.cls[2].reserved_cells = cell_count_t'(NumCells - 2048);
    derive_config();
    repeat (QuietCycles) step();
    settle("alpha 8 start");
    while (8 * free_shared() - shared_use(
        0
    ) >= free_shared()) begin
      if (admit_ok[0] !== 1'b1) break;
      hold_and_wait(0);
    end
    settle("alpha 8 threshold limited");
    if (ideal_reservable(0) < 19 || 8 * free_shared() - shared_use(0) >= free_shared()) begin
      fail($sformatf(
           "setup: class 0 reservable %0d, free shared %0d", ideal_reservable(0), free_shared()));
    end
    k = ((ideal_reservable(0) - 3) / 8) / 2;
    level = ideal_reservable(0) - 8 * k - 3;
    set_levels(level, 0);
    settle("alpha 8 level");
    expect_room(k, "alpha 8 level");
    expect_room(expected_room(), "alpha 8 level");
    charge_cycle(k, 0);
    settle("alpha 8 room charged");
    if (longint'(reservable[0]) != level + 3) begin
      fail(
          $sformatf(
          "alpha 8: reservable %0d after a charge of %0d, expected %0d", reservable[0], k, level + 3
          ));
    end
    expect_room(0, "alpha 8 room charged");
    return_cycle(k);
    settle("alpha 8 charge returned");
    expect_room(k, "alpha 8 charge returned");

    // Leaked cells lower the pool term by their count until the reinit
    reinitialize();
    monitor_config(NumCells);
    repeat (QuietCycles) step();
    settle("pool term before a leak");
    room_before = longint'(mon_room);
    expect_room(expected_room(), "pool term before a leak");
    leak_cycle(50, 20);
    settle("pool term after a leak");
    expect_room(room_before - 20, "pool term after a leak");
    if (mon_charged != '0) fail($sformatf("MON_CHARGED %0d after a leak", mon_charged));
    leak_cycle(30, 30);
    settle("pool term after a second leak");
    expect_room(room_before - 50, "pool term after a second leak");
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    settle("pool term after the reinit");
    expect_room(room_before, "pool term after the reinit");

    // Leaked cells lower the headroom term of an alpha 8 class by an eighth
    cfg.cls[0].alpha_log2 = 3'd3;
    set_levels(NumCells / 2, 0);
    settle("headroom term before a leak");
    room_before = longint'(mon_room);
    expect_room(expected_room(), "headroom term before a leak");
    expect_room((ideal_reservable(0) - NumCells / 2) / 8, "headroom term before a leak");
    leak_cycle(64, 40);
    settle("headroom term after a leak");
    expect_room(expected_room(), "headroom term after a leak");
    if (longint'(mon_room) >= room_before) fail("leak did not lower the headroom term");
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    settle("headroom term after the reinit");
    expect_room(room_before, "headroom term after the reinit");
    charges_on = 1;
  endtask

  initial begin
    errors = 0;
    safety_checks = 0;
    exact_checks = 0;
    wake_checks = 0;
    holds = 0;
    refused_cycles = 0;
    pool_admits = 0;
    threshold_refusals = 0;
    hold_percent = 50;
    charges_on = 1;
    charge_count = 0;
    credit_count = 0;
    held_free_count = 0;
    return_count = 0;
    room_checks = 0;
    headroom_checks = 0;
    headroom_limited = 0;
    leak_count = 0;
    spy_charge_count = 0;
    spy_return_count = 0;
    joint_charge_count = 0;
    joint_return_count = 0;
    spy_room_checks = 0;
    space_state = SpaceUnknown;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    drive_idle();
    hold_valid = 1'b0;
    hold_cls = '0;
    decided_valid = 1'b0;
    decided_cls = '0;
    last_admit_ok = '0;
    cycle = 0;
    clear_reference();
    random_config(1, 0);

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    check_release_count_cleared("after reset");
    rst_n = 1'b1;
    repeat (QuietCycles) step();
    check_exact("after reset");
    $display("tb_evb_admit: reset done, %0d classes, test %s", NumClasses, test_name);

    // The spy test runs the spy's cases and traffic alone
    if (test_name == "spy") begin
      spy_cases();
      monitor_traffic(6000);
      check_spy_run();
      finish_test();
    end

    // Sweep alpha from 1/16 to 8 over random sizes
    for (int alpha = -4; alpha <= 3; alpha++) begin
      for (int style = 0; style < 3; style++) begin
        reinitialize();
        random_config(style, alpha);
        hold_percent = (style == 1) ? 100 : 60;
        repeat (QuietCycles) step();
        run_phase($sformatf("alpha 2^%0d style %0d", alpha, style), 1500);
        fill_check($sformatf("alpha 2^%0d style %0d", alpha, style));
        $display(
            "tb_evb_admit: alpha 2^%0d, reserve %0d: %0d holds, %0d pool admits, %0d refusals, %0d charges, %0d errors",
            alpha, style, holds, pool_admits, threshold_refusals, charge_count, errors);
      end
      threshold_boundary(alpha);
      busy_level_boundary(alpha);
    end

    monitor_cases();
    headroom_cases();
    spy_cases();
    monitor_traffic(6000);

    // One lossless class with no reservation keeps one maximum event
    reinitialize();
    random_config(0, -4);
    cfg.cls[0].lossless = 1'b1;
    cfg.cls[1].lossless = 1'b0;
    cfg.cls[1].alpha_log2 = 3'd3;
    cfg.cls[1].frag_max_cells = frag_cells_t'((NumCells / (NumPorts * 4) < MaxFragCells) ?
                                              NumCells / (NumPorts * 4) : MaxFragCells);
    cfg.cls[1].expected = '1;
    derive_config();
    repeat (QuietCycles) step();
    for (int i = 0; i < 4 * MaxEvents && !cfg.invalid; i++) begin
      if (admit_ok[1]) open_event(1);
      step();
      drive_idle();
      check_safety();
    end
    repeat (QuietCycles) step();
    check_exact("lossless keeps one event");
    begin
      logic seen;
      seen = admit_ok[0];
      step();
      check_exact("lossless keeps one event");
      seen = seen | admit_ok[0];
      if (seen !== 1'b1) fail("lossless class lost its one-event reservation");
    end
    $display("tb_evb_admit: lossless class still admitted with the pool taken (%0d cells used)",
             used[1]);

    // An invalid configuration admits nothing
    reinitialize();
    random_config(1, 0);
    cfg.cls[2].reserved_cells = cell_count_t'(NumCells);
    cfg.cls[3].reserved_cells = cell_count_t'(NumCells);
    derive_config();
    repeat (QuietCycles) step();
    check_exact("invalid configuration");
    if (admit_ok !== '0) fail("invalid configuration admitted");

    // Reset in mid-traffic, then traffic again
    reinitialize();
    random_config(1, 1);
    repeat (QuietCycles) step();
    run_phase("before reset", 500);
    rst_n = 1'b0;
    drive_idle();
    hold_valid = 1'b0;
    decided_valid = 1'b0;
    clear_reference();
    @(negedge clk);
    check_release_count_cleared("after mid-traffic reset");
    rst_n = 1'b1;
    repeat (QuietCycles) step();
    check_exact("after mid-traffic reset");
    run_phase("after reset", 1000);
    $display("tb_evb_admit: reset in mid-traffic, %0d errors", errors);

    // Admission back after reset, reinit and a configuration change
    large_event_config();
    rst_n = 1'b0;
    drive_idle();
    hold_valid = 1'b0;
    decided_valid = 1'b0;
    clear_reference();
    @(negedge clk);
    rst_n = 1'b1;
    step();
    settle_wake_check("settle after reset", 1);

    for (int i = 0; i < MaxEvents && admit_ok != '0; i++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (admit_ok[c]) begin
          open_event(c);
          break;
        end
      end
      step();
      drive_idle();
      repeat (QuietCycles) step();
    end
    check_exact("buffer held before reinit");
    reinit = 1'b1;
    step();
    reinit = 1'b0;
    clear_reference();
    settle_wake_check("reinit with the buffer held", 0);

    cfg.cls[2].alpha_log2 = 3'd1;
    derive_config();
    settle_wake_check("settle after a configuration change", 1);
    repeat (QuietCycles) step();
    check_exact("after the settle checks");
    settle_end_shortage_check();

    check_spy_run();
    $display("tb_evb_admit: %0d charges, %0d returns, %0d keep credits, %0d held frees",
             charge_count, return_count, credit_count, held_free_count);
    $display(
        "tb_evb_admit: %0d leaks, %0d headroom bound checks, %0d settled rooms headroom limited",
        leak_count, headroom_checks, headroom_limited);
    if (charge_count < 500 || return_count < 200 || credit_count < 500 || held_free_count < 500) begin
      fail("weak run of the monitoring moves");
    end
    if (leak_count < 10 || headroom_limited < 10)
      fail("weak run of the leaks and the headroom term");
    if (holds < 1000 || pool_admits == 0 || refused_cycles == 0 || threshold_refusals == 0) begin
      fail($sformatf(
           "weak run: %0d holds, %0d pool admits, %0d refused cycles",
           holds,
           pool_admits,
           refused_cycles
           ));
    end
    finish_test();
  end

  // The spy's moves must have been seen often enough to mean something
  task automatic check_spy_run();
    $display(
        "tb_evb_admit: %0d spy charges, %0d spy returns, %0d beside copies, %0d returns with a copy's, %0d spy room checks",
        spy_charge_count, spy_return_count, joint_charge_count, joint_return_count,
        spy_room_checks);
    if (spy_charge_count < 200 || spy_return_count < 100 || joint_charge_count < 20 ||
        joint_return_count < 20) begin
      fail("weak run of the spy's charges");
    end
  endtask

  task automatic finish_test();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_evb_admit failed");
    end else begin
      $display("TEST PASSED: %0d holds, %0d safety, %0d exact, %0d room and %0d wake-up checks",
               holds, safety_checks, exact_checks, room_checks, wake_checks);
    end
    $finish;
  endtask

endmodule
