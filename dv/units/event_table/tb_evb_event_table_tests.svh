// Event table test scenarios

// Headers of one event back to back, two new events interleaved, and the rate
task automatic test_back_to_back();
  int  events;
  real rate;
  $display("back_to_back: one event from every port in consecutive cycles");
  set_config(ModeData, '1, '0, '0, 4);
  for (int p = 0; p < P; p++) send_header(p, 32'd100, 0, 40);
  wait_cycles(P + 10);
  for (int p = 1; p < P; p++) begin
    if (last_rsp[p].handle != last_rsp[0].handle) fail("joins did not find the opened handle");
    expect_rsp(p, DispAccept);
  end

  $display("back_to_back: two new events interleaved, first fragments in consecutive cycles");
  for (int p = 0; p < P; p++) send_header(p, (p % 2 == 0) ? 32'd200 : 32'd201, 1, 16);
  wait_cycles(P + 10);
  for (int p = 2; p < P; p++) begin
    if (last_rsp[p].handle != last_rsp[p%2].handle) fail("interleaved joins lost their event");
  end
  if (last_rsp[0].handle == last_rsp[1].handle) fail("two events share a handle");
  drain();

  $display("back_to_back: header rate with every port offering headers");
  responses = 0;
  first_rsp_cycle = -1;
  events = (H / 2 < 64) ? H / 2 : 64;
  for (int e = 0; e < events; e++) begin
    for (int p = 0; p < P; p++) send_header(p, 32'd1000 + e, e % C, rand_range(0, 300));
  end
  while (header_queue.size() > 0 || inflight.size() > 0) @(posedge clk);
  rate = real'(responses) / real'(last_any_rsp_cycle - first_rsp_cycle + 1);
  $display("back_to_back: %0d headers answered in %0d cycles, %.3f headers per cycle", responses,
           last_any_rsp_cycle - first_rsp_cycle + 1, rate);
  if (rate < 0.999) fail("header rate below one per cycle");
endtask

// Trigger-driven mode: accept and header together, retry, orphans, rejection, duplicates
task automatic test_trigger();
  int h;
  $display("trigger: accept and header of one ID in the same cycle");
  set_config(ModeTrigger, 4'b0111, '0, '0, 4);
  auto_close = 1'b0;
  send_accept(32'd10, 0, 12'h10, 2);
  send_header(0, 32'd10, 0, 64, 12'h10);
  wait_cycles(12);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;

  $display("trigger: accept and header of one ID with the accept queued behind others");
  send_accept(32'd11, 0);
  send_accept(32'd12, 0);
  send_accept(32'd13, 0);
  send_header(1, 32'd13, 0, 16);
  wait_cycles(16);

  $display("trigger: header ahead of its accept is retried, then joins");
  send_header(0, 32'd20, 0, 16);
  wait_cycles(10);
  expect_rsp(0, DispRetry);
  send_accept(32'd20, 0);
  wait_cycles(20);
  expect_rsp(0, DispAccept);

  $display("trigger: duplicate header");
  send_header(0, 32'd10, 0, 16, 12'h10);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropDuplicate);

  $display("trigger: orphan at once, behind a processed accept");
  send_header(2, 32'd15, 0, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropOrphan);

  $display("trigger: orphan after the wait limit");
  send_header(3, 32'd40, 0, 16);
  wait_cycles(8);
  expect_rsp(3, DispRetry);
  wait_cycles(int'(cfg.orphan_wait) + 20);
  expect_rsp(3, DispDrop, DropOrphan);

  $display("trigger: accept not newer than the newest accepted ID is rejected");
  send_accept(32'd18, 0);
  send_accept(32'd20, 0);
  wait_cycles(12);

  $display("trigger: BCID mismatch and truncation flags");
  send_header(3, 32'd10, 0, 16 * 4 + 1, 12'h11);
  wait_cycles(8);
  if (!last_rsp[3].bcid_mismatch || !last_rsp[3].truncated) fail("flags missing on the join");

  $display("trigger: lossy accept refused at open, its header dropped");
  admit_next = 4'b0111;
  send_accept(32'd50, 3);
  wait_cycles(10);
  send_header(0, 32'd50, 3, 16);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropRefused);

  $display("trigger: lossless accept waits for admission");
  admit_next = 4'b0110;
  send_accept(32'd60, 0);
  send_accept(32'd61, 1);
  wait_cycles(30);
  if (trig_sent.size() == 0) fail("accept did not wait");
  admit_next = '1;
  wait_cycles(20);
  if (trig_sent.size() != 0) fail("waiting accept never opened");
  auto_close = 1'b1;
  for (int hh = 0; hh < H; hh++) begin
    if (mh[hh].used && !mh[hh].closed) begin
      for (int p = 0; p < P; p++) begin
        if (mh[hh].seen[p] && !mh[hh].done[p]) close_fragment(p, hh, 1);
      end
    end
  end
endtask

// Set overflow into the CAM, a full CAM, and the retry wake on release
task automatic test_overflow();
  int opened;
  int h;
  $display("overflow: fill one set and the CAM with one lossless class");
  set_config(ModeData, 4'b0001, '0, '0, 2);
  for (int c = 1; c < C; c++) cfg.cls[c].expected_enabled = '0;
  auto_close  = 1'b0;
  auto_commit = 1'b0;
  for (int k = 0; k < NumWays + E + 1; k++) send_header(0, 32'(k * S + 3), 0, 16);
  wait_cycles(NumWays + E + 12);
  $display("overflow: CAM holds %0d entries", cam_used);
  if (int'(cam_used) != E) fail("CAM not full");
  expect_rsp(0, DispRetry);

  $display("overflow: a close frees the CAM entry and the retried header opens");
  h = -1;
  for (int hh = 0; hh < H; hh++) if (mh[hh].used && mh[hh].in_cam && h < 0) h = hh;
  commit_handle(h, 1'b1, 0);
  wait_cycles(60);
  expect_rsp(0, DispAccept);

  $display("overflow: lossy class with reservations for the lossless classes");
  set_config(ModeData, 4'b0011, '0, '0, 2);
  for (int k = 0; k < 6; k++) send_header(1, 32'(k * S + 5), 2, 16);
  wait_cycles(20);
  auto_commit = 1'b1;
  for (int hh = 0; hh < H; hh++) begin
    if (mh[hh].used && !mh[hh].closed) commit_handle(hh, 1'b1, rand_range(0, 10));
  end
  wait_cycles(40);
  auto_close = 1'b1;
endtask

// Lateness by watermark, tombstone and order, and the lossy drop at open
task automatic test_late();
  int h;
  $display("late: complete an event, then send it again");
  set_config(ModeData, 4'b0011, 4'b0010, '0, 2);
  for (int p = 0; p < P; p++) send_header(p, 32'd50, 0, 16);
  wait_cycles(P + 60);
  send_header(0, 32'd50, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropLate);

  $display("late: an older ID after the watermark moved");
  send_header(1, 32'd40, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispDrop, DropLate);

  $display("late: ID-ordered class opens an older event out of order");
  send_header(0, 32'd70, 1, 16);
  wait_cycles(8);
  send_header(0, 32'd65, 1, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);

  $display("late: lossy class drops the whole event at open");
  admit_next = 4'b1011;
  send_header(2, 32'd80, 2, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropRefused);
  admit_next = '1;
  send_header(3, 32'd80, 2, 16);
  wait_cycles(8);
  expect_rsp(3, DispDrop, DropRefused);

  $display("late: an ID more than a quarter of the range behind the newest opened ID");
  send_header(0, 32'h6000_0032, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'h1000_0000, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropLate);

  $display("late: ID-ordered IDs a quarter apart, the third half the range past the watermark");
  close_all();
  drain();
  for (int p = 0; p < P; p++) send_header(p, 32'h4000_0000, 1, 16);
  wait_cycles(P + 10);
  for (int p = 0; p < P - 1; p++) send_header(p, 32'h8000_0000, 1, 16);
  wait_cycles(P + 100);
  for (int p = 0; p < P; p++) begin
    send_header(p, 32'hC000_0000, 1, 16);
    wait_cycles(8);
    expect_rsp(p, DispAccept);
  end

  $display("late: a watermark a quarter of the range behind the newest ID is cleared");
  send_header(0, 32'h7000_0000, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(1, 32'hB000_0000, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  send_header(2, 32'hC800_0000, 2, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);

  $display("late: start of run clears watermarks and tombstones");
  drain();
  close_all();
  drain();
  run_start_pulse();
  send_header(0, 32'd50, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
endtask

// A close in the commit cycle is in the event, one a cycle later is late
task automatic test_commit_race();
  int h;
  for (int forward = 0; forward < 2; forward++) begin
    $display("commit_race: timeout with the last two ports closing at the commit, forward %0d",
             forward);
    set_config(ModeData, '1, '0, 4'(forward ? 4'b1111 : 4'b0000), 2);
    auto_close  = 1'b0;
    auto_commit = 1'b0;
    for (int p = 0; p < P; p++) send_header(p, 32'(300 + 2 * forward), 0, 16);
    wait_cycles(P + 10);
    h = last_rsp[0].handle;
    for (int p = 0; p < P - 2; p++) close_fragment(p, h, 0);
    wait_cycles(5);
    close_fragment(P - 2, h, 0);
    commit_handle(h, 1'b1, 0);
    close_fragment(P - 1, h, 1);
    wait_cycles(40);

    $display("commit_race: timeout with the last port closing after the commit cycle, forward %0d",
             forward);
    for (int p = 0; p < P; p++) send_header(p, 32'(301 + 2 * forward), 0, 16);
    wait_cycles(P + 10);
    h = last_rsp[0].handle;
    for (int p = 0; p < P - 1; p++) close_fragment(p, h, 0);
    wait_cycles(5);
    commit_handle(h, 1'b1, 0);
    close_fragment(P - 1, h, 2);
    wait_cycles(40);
    auto_close  = 1'b1;
    auto_commit = 1'b1;
  end
endtask

// A handle is reused only after every release condition holds
task automatic test_reuse();
  $display("reuse: one expected port, every handle opened");
  set_config(ModeData, '1, '0, '0, 2);
  for (int c = 0; c < C; c++) begin
    cfg.cls[c].expected_enabled = port_mask_t'(1);
    cfg.cls[c].max_event_cells  = cell_count_t'(2);
  end
  auto_close = 1'b0;
  auto_sched = 1'b0;
  for (int e = 0; e < H; e++) send_header(0, 32'(5000 + e), 0, 16);
  send_header(0, 32'(5000 + H), 0, 16);
  wait_cycles(H + 20);
  expect_rsp(0, DispRetry);

  $display("reuse: close, commit and release in a spread order");
  for (int h = 0; h < H; h++) begin
    if (mh[h].used) close_fragment(0, h, rand_range(0, 40));
  end
  wait_cycles(60);
  for (int h = 0; h < H; h++) begin
    if (mh[h].used && mh[h].closed) sched_release(h, rand_range(10, 80));
  end
  wait_cycles(200);
  expect_rsp(0, DispAccept);
  auto_close = 1'b1;
  auto_sched = 1'b1;

endtask

// A header joins an open event by ID alone, whatever its class field
task automatic test_class_field();
  int h;
  $display("class_field: classes 0 and 1 expect ports 0 and 1, class 2 expects none");
  set_config(ModeData, 4'b0111, '0, '0, 4);
  for (int c = 0; c < C; c++) begin
    cfg.cls[c].expected = '0;
    cfg.cls[c].expected_enabled = '0;
    cfg.cls[c].max_event_cells = '0;
  end
  for (int c = 0; c < 2; c++) begin
    cfg.cls[c].expected = port_mask_t'(2'b11);
    cfg.cls[c].expected_enabled = port_mask_t'(2'b11);
    cfg.cls[c].frag_max_cells = frag_cells_t'(2 + 2 * c);
    cfg.cls[c].max_event_cells = cell_count_t'(2 * (2 + 2 * c));
  end

  $display("class_field: event 451 opened as class 0, joined by a class 2 header");
  send_header(0, 32'd451, 0, 64);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;
  wait_cycles(300);
  send_header(1, 32'd451, 2, 64);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  if (last_rsp[1].handle != handle_t'(h)) fail("class 2 header did not join event 451");

  $display("class_field: event 452 opened as class 0, joined by a class 1 header");
  send_header(0, 32'd452, 0, 64);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  h = last_rsp[0].handle;
  wait_cycles(300);
  send_header(1, 32'd452, 1, 64);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  if (last_rsp[1].handle != handle_t'(h)) fail("class 1 header opened a second event 452");

  $display("class_field: headers of classes 1 and 0 for event 453 in consecutive cycles");
  send_header(0, 32'd453, 1, 64);
  send_header(1, 32'd453, 0, 64);
  wait_cycles(12);
  expect_rsp(0, DispAccept);
  expect_rsp(1, DispAccept);
  if (last_rsp[1].handle != last_rsp[0].handle) fail("back-to-back header missed event 453");

  $display("class_field: duplicate with another class field");
  send_header(0, 32'd453, 2, 64);
  wait_cycles(8);
  expect_rsp(0, DispDrop, DropDuplicate);
  drain();

  $display("class_field: trigger-driven accept of class 0, header of class 3");
  cfg.mode = ModeTrigger;
  send_accept(32'd460, 0);
  wait_cycles(10);
  send_header(1, 32'd460, 3, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
endtask

// Mixed traffic against the model
task automatic test_random(int operations);
  build_mode_e mode;
  event_id_t base;
  int live[$];
  mode = (rand_range(0, 1) == 0) ? ModeData : ModeTrigger;
  set_config(mode, 4'(rand_range(0, 15)), 4'(rand_range(0, 15)), 4'(rand_range(0, 15)), rand_range(
             1, 8));
  for (int c = 0; c < C; c++) begin
    port_mask_t mask;
    mask = port_mask_t'(rand_next()) | port_mask_t'(1);
    cfg.cls[c].expected_enabled = mask;
    cfg.cls[c].max_event_cells = cell_count_t'(popcount(mask) * int'(cfg.cls[c].frag_max_cells));
  end
  $display("random: %s mode, lossless %b, ordered %b, forward %b, share %0d, %0d operations",
           mode == ModeData ? "data-driven" : "trigger-driven", {
           cfg.cls[3].lossless, cfg.cls[2].lossless, cfg.cls[1].lossless, cfg.cls[0].lossless}, {
           cfg.cls[3].id_ordered, cfg.cls[2].id_ordered, cfg.cls[1].id_ordered,
           cfg.cls[0].id_ordered}, {cfg.cls[3].forward_partial, cfg.cls[2].forward_partial,
                                    cfg.cls[1].forward_partial, cfg.cls[0].forward_partial},
           cfg.cls[0].frag_max_cells, operations);
  timeout_cycles = rand_range(100, 600);
  base = rand_next();
  for (int op = 0; op < operations; op++) begin
    int kind;
    event_id_t id;
    int c;
    kind = rand_range(0, 99);
    id = base + event_id_t'(op / 3) + event_id_t'(rand_range(0, 4));
    c = int'(id % C);
    if (kind < 70) begin
      int p;
      p = rand_range(0, P - 1);
      if (cfg.cls[c].expected_enabled[p] || rand_range(0, 9) == 0) begin
        send_header(p, id, c, rand_range(0, 200), 12'(rand_range(0, 1)));
      end
    end else if (kind < 85 && mode == ModeTrigger) begin
      send_accept(id + event_id_t'(rand_range(0, 3)), c, '0, rand_range(-1, 3));
    end else if (kind < 88) begin
      int h;
      h = rand_range(0, H - 1);
      if (mh[h].used && !mh[h].closed && !committed[h]) commit_handle(h, 1'b1);
    end else if (kind < 90) begin
      admit_next = 4'(rand_next());
    end else if (kind < 92) begin
      admit_next = '1;
    end
    if (rand_range(0, 2) == 0) @(posedge clk);
    for (int waited = 0; header_queue.size() > 8 || trig_queue.size() > 4; waited++) begin
      if (waited > 200) admit_next = '1;
      @(posedge clk);
    end
  end
  admit_next = '1;
endtask

// Handle of the open event with an ID
function automatic int handle_of(event_id_t id);
  if (!open_events.exists(key_of(id))) begin
    fail($sformatf("no open event with id %h", id));
    return 0;
  end
  return open_events[key_of(id)];
endfunction

// Out-of-order opens, running out of places, and the return of a place
task automatic test_out_of_order();
  int h;
  $display("out_of_order: an older ID of an ID-ordered class opens out of order");
  set_config(ModeData, 4'b0001, 4'b0011, '0, 2);
  send_header(0, 32'd100, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'd90, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);

  $display("out_of_order: a lossless class takes every place, then is answered retry");
  for (int i = 1; i < NumSideEntries; i++) begin
    send_header(0, 32'd90 - event_id_t'(i), 0, 16);
    wait_cycles(8);
    expect_rsp(0, DispAccept);
  end
  send_header(1, 32'd95, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispRetry);

  // Close the oldest, so that the watermark stays below the retried ID
  $display("out_of_order: a returned place wakes the retried port, which opens");
  h = handle_of(32'd90 - event_id_t'(NumSideEntries - 1));
  commit_handle(h, 1'b1);
  wait_cycles(60);
  expect_rsp(1, DispAccept);
  if (!open_events.exists(key_of(32'd95))) fail("retried out-of-order header did not open");

  $display("out_of_order: a lossy class without a place drops the whole event");
  send_header(2, 32'd300, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);
  send_header(2, 32'd290, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropRefused);
  send_header(3, 32'd290, 1, 16);
  wait_cycles(8);
  expect_rsp(3, DispDrop, DropRefused);
  close_all();
  drain();

  // Leave the last free place to the lossless class, which holds none
  $display("out_of_order: a lossy class leaves the last place to a lossless class");
  send_header(2, 32'd1000, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);
  for (int i = 1; i < NumSideEntries; i++) begin
    send_header(2, 32'd1000 - event_id_t'(i), 1, 16);
    wait_cycles(8);
    expect_rsp(2, DispAccept);
  end
  send_header(2, 32'd900, 1, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropRefused);
  send_header(0, 32'd2000, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'd1999, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  close_all();
  drain();

  $display("out_of_order: the first open after a run start is in order");
  run_start_pulse();
  send_header(0, 32'd10, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  close_all();
  drain();
endtask

// Out-of-order opens across the wrap of the 32-bit ID
task automatic test_out_of_order_wrap();
  int h;
  $display("out_of_order_wrap: IDs on both sides of zero");
  set_config(ModeData, 4'b0000, 4'b0001, '0, 2);
  send_header(0, 32'h0000_0005, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(0, 32'hFFFF_FFF0, 0, 16);
  wait_cycles(8);
  expect_rsp(0, DispAccept);
  send_header(1, 32'h0000_0009, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);
  send_header(1, 32'hFFFF_FFFE, 0, 16);
  wait_cycles(8);
  expect_rsp(1, DispAccept);

  $display("out_of_order_wrap: the watermark past zero makes older IDs late");
  h = handle_of(32'hFFFF_FFFE);
  commit_handle(h, 1'b1);
  wait_cycles(40);
  send_header(2, 32'hFFFF_FFF8, 0, 16);
  wait_cycles(8);
  expect_rsp(2, DispDrop, DropLate);
  send_header(2, 32'h0000_0007, 0, 16);
  wait_cycles(8);
  expect_rsp(2, DispAccept);
  send_header(3, 32'hFFFF_FFF0, 0, 16);
  wait_cycles(8);
  expect_rsp(3, DispAccept);
  close_all();
  drain();
endtask

task automatic run_test();
  rst_n = 1'b0;
  wait_cycles(4);
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  case (test_name)
    "back_to_back": test_back_to_back();
    "trigger": test_trigger();
    "overflow": test_overflow();
    "late": test_late();
    "commit_race": test_commit_race();
    "reuse": test_reuse();
    "class_field": test_class_field();
    "out_of_order": test_out_of_order();
    "out_of_order_wrap": test_out_of_order_wrap();
    "random": test_random(3000);
    default: fail({"unknown test ", test_name});
  endcase
endtask
