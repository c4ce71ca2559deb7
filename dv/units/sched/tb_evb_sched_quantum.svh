// Monitor quantum tests

      // Run the monitor queue with a quantum of 0, which acts as 1, beside a class that keeps
      // the monitoring destination busy. Every copy must still leave.
      "mon_zero_quantum": begin : zero_quantum
        int issued;
        int queued[2];
        int reported;
        longint unsigned backlog_mon;
        mon_setup(0, 30000, 30000, 0);
        cfg.mode = ModeTrigger;
        cfg.dest_enable = 4'b0011;
        set_class(0, 0, PolicyHint, 8192);
        set_class(1, 0, PolicyHint, 8192);
        cfg.cls[0].mon_prescale = 1;
        stall_pct = 0;
        issued = 0;
        reported = 0;

        // Keep both classes queued, chosen class 0 at destination 1 and class 1 at destination 0
        while (issued < num_events) begin
          @(posedge clk);
          foreach (queued[c]) queued[c] = 0;
          for (int h = 0; h < NumHandles; h++) begin
            if (events[h].live && !events[h].sent) queued[events[h].open.cls]++;
          end
          foreach (open_requests[i]) queued[open_requests[i].cls]++;
          for (int c = 0; c < 2; c++) begin
            if (queued[c] < 4 && free_handles.size() > 8) begin
              handle_t h;
              h = request_open_to(class_t'(c), 32 * $urandom_range(200, 8), 1 - c);
              request_close(h, 0);
              issued++;
            end
          end
          if (issued >= reported + 200) begin
            reported = issued;
            $display("tb_evb_sched: zero quantum: %0d issued, %0d copies made, %0d sent",
                     issued, copies_made[0], copies_done);
          end
        end
        backlog_mon = mon_bytes;
        drain("zero monitor quantum");
        $display("tb_evb_sched: zero quantum: %0d copies, %0d monitor bytes during the backlog",
                 copies_made[0], backlog_mon);
        if (copies_made[0] == 0) fail("no copy made with a zero monitor quantum");
      end
