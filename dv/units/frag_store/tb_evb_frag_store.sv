// Fragment store testbench

`timescale 1ns / 1ps

module tb_evb_frag_store;
  import evb_pkg::*;

  localparam int unsigned LinkTestCells = (NumCells >= 4096) ? 512 : NumCells / 8;
  localparam int unsigned NumDescReaders = NumDests + 1;
  localparam int unsigned SpyReader = NumDests;
  localparam int unsigned DescWriteBound = 8;
  localparam int unsigned LinkWriteBound = 64;
  localparam int unsigned DrainBound = 64;
  localparam int unsigned WalkerBound = 2000;
  localparam longint unsigned CycleLimit = 2_000_000;

  // Walk job with the cells it must free
  class Job;
    int id;
    handle_t handle;
    port_mask_t mask;
    class_t cls;
    int pending;
    bit hold;
    bit release_walk;
    int unreached;
    int bypassed;
    int frag_start[$];
    int frag_count[$];
    int cells[$];
    bit expect_free[int];
    bit freed[int];
    longint submitted_cycle;
  endclass

  typedef struct {
    handle_t handle;
    desc_t   desc;
    int      job;
  } desc_write_t;

  typedef struct {
    port_t   port;
    handle_t handle;
  } desc_read_t;

  typedef struct {
    link_write_t link;
    int          job;
  } link_item_t;

  typedef struct {
    longint     due;
    int         slot;
    cell_addr_t cell_id;
    cell_addr_t next;
    int         error;
    bit         directed;
  } link_expect_t;

  logic                              clk;
  logic                              rst_n;

  // DUT ports
  port_mask_t                        desc_wr_valid;
  evb_ingress_pkg::desc_pending_t [NumPorts-1:0] pending_rec;
  int                                pending_refused;
  handle_t      [      NumPorts-1:0] desc_wr_handle;
  desc_t        [      NumPorts-1:0] desc_wr;
  port_mask_t                        desc_wr_ready;
  logic         [      NumDescReaders-1:0] desc_rd_valid;
  port_t        [      NumDescReaders-1:0] desc_rd_port;
  handle_t      [      NumDescReaders-1:0] desc_rd_handle;
  logic         [      NumDescReaders-1:0] desc_rd_ready;
  logic         [      NumDescReaders-1:0] desc_return_valid;
  desc_t        [      NumDescReaders-1:0] desc_return;
  port_mask_t                        link_wr_valid;
  link_write_t  [      NumPorts-1:0] link_wr;
  port_mask_t                        link_wr_ready;
  logic         [  NumReadSlots-1:0] link_rd_valid;
  cell_addr_t   [  NumReadSlots-1:0] link_rd_cell;
  link_read_t   [  NumReadSlots-1:0] link_rd;
  bank_mask_t                        link_block;
  bank_mask_t                        link_block_last;
  logic                              walk_valid;
  walk_job_t                         walk;
  logic                              walk_ready;
  logic                              release_valid;
  walk_job_t                         release_job;
  logic                              release_ready;
  logic                              walk_done_valid;
  walk_done_t                        walk_done;
  logic         [NumWalkerFrees-1:0] free_valid;
  cell_free_t   [NumWalkerFrees-1:0] free;
  logic                              idle;
  ecc_stat_t                         ecc_stat;

  // Reference state
  desc_t                             ref_desc             [  NumPorts] [NumHandles];
  bit                                ref_desc_valid       [  NumPorts] [NumHandles];
  int                                desc_pending         [  NumPorts] [NumHandles];
  cell_addr_t                        ref_link             [  NumCells];
  bit                                ref_link_valid       [  NumCells];
  int                                ref_link_error       [  NumCells];
  int                                link_pending         [  NumCells];
  int                                link_test_cells      [         $];
  int                                pool                 [  NumBanks] [         $];

  // Stimulus queues
  desc_write_t                       desc_wr_queue        [  NumPorts] [         $];
  int                                desc_wr_job          [  NumPorts];
  int                                desc_wr_wait         [  NumPorts];
  desc_read_t                        desc_rd_queue        [  NumDescReaders] [         $];
  desc_t                             desc_expect          [  NumDescReaders] [         $];
  link_item_t                        link_wr_queue        [  NumPorts] [         $];
  int                                link_wr_job          [  NumPorts];
  int                                link_wr_wait         [  NumPorts];
  cell_addr_t                        directed_reads       [         $];
  link_expect_t                      link_expect          [         $];
  Job                                jobs                 [int];
  Job                                submit_queue         [         $];
  Job                                release_queue        [         $];
  Job                                walking;
  Job                                inflight             [         $];
  int                                cell_owner           [int];
  int                                next_job_id;
  int                                directed_due;
  int                                double_queued_reads;
  bit                                handle_busy          [NumHandles];
  bit                                desc_rd_taken        [  NumDescReaders];
  bit                                walk_taken;
  bit                                release_taken;

  // Buffer model settings
  int                                random_read_rate;
  bit                                hammer_enable;
  bank_t                             hammer_bank;
  int                                hammer_cells         [         $];
  int                                desc_read_rate;
  int                                desc_write_rate;

  // Counters
  longint                            cycle;
  int                                errors;
  int                                checks;
  int                                desc_writes_done;
  int                                desc_reads_done;
  int                                spy_desc_reads;
  int                                desc_write_wait_max;
  int                                link_writes_done;
  int                                link_write_wait_max;
  int                                link_reads_checked;
  int                                forwarded_reads;
  int                                block_cycles         [  NumBanks];
  int                                walker_blocks;
  int                                frees_seen;
  int                                jobs_done;
  int                                corrected_seen;
  int                                uncorrectable_seen;
  int                                walker_corrected;
  int                                walker_uncorrectable;
  int                                held_frees;
  int                                release_jobs_done;
  int                                unreached_total;
  int                                bypassed_max;
  int                                both_waiting;
  bank_mask_t                        buffer_banks_history [longint];

  evb_frag_store dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .desc_wr_valid_i    (desc_wr_valid),
      .desc_wr_handle_i   (desc_wr_handle),
      .desc_wr_i          (desc_wr),
      .desc_wr_ready_o    (desc_wr_ready),
      .desc_pending_i     (pending_rec),
      .desc_rd_valid_i    (desc_rd_valid[NumDests-1:0]),
      .desc_rd_port_i     (desc_rd_port[NumDests-1:0]),
      .desc_rd_handle_i   (desc_rd_handle[NumDests-1:0]),
      .desc_rd_ready_o    (desc_rd_ready[NumDests-1:0]),
      .desc_return_valid_o(desc_return_valid[NumDests-1:0]),
      .desc_return_o      (desc_return[NumDests-1:0]),
      .spy_desc_rd_valid_i(desc_rd_valid[SpyReader]),
      .spy_desc_rd_port_i (desc_rd_port[SpyReader]),
      .spy_desc_rd_handle_i(desc_rd_handle[SpyReader]),
      .spy_desc_rd_ready_o(desc_rd_ready[SpyReader]),
      .spy_desc_return_valid_o(desc_return_valid[SpyReader]),
      .spy_desc_return_o  (desc_return[SpyReader]),
      .link_wr_valid_i    (link_wr_valid),
      .link_wr_i          (link_wr),
      .link_wr_ready_o    (link_wr_ready),
      .link_rd_valid_i    (link_rd_valid),
      .link_rd_cell_i     (link_rd_cell),
      .link_rd_o          (link_rd),
      .link_block_o       (link_block),
      .walk_valid_i       (walk_valid),
      .walk_i             (walk),
      .walk_ready_o       (walk_ready),
      .release_walk_valid_i(release_valid),
      .release_walk_i     (release_job),
      .release_walk_ready_o(release_ready),
      .walk_done_valid_o  (walk_done_valid),
      .walk_done_o        (walk_done),
      .free_valid_o       (free_valid),
      .free_o             (free),
      .idle_o             (idle),
      .ecc_stat_o         (ecc_stat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      finish_test();
    end
  endfunction

  function automatic cell_addr_t to_cell(int index);
    return cell_addr_t'(index);
  endfunction

  function automatic desc_t random_desc();
    desc_t desc;
    for (int j = 0; j < NumChains; j++) begin
      desc.head[j] = cell_addr_t'($urandom);
    end
    desc.cells        = frag_cells_t'($urandom);
    desc.stored_words = length_t'($urandom);
    desc.length       = length_t'($urandom);
    desc.bcid         = bcid_t'($urandom);
    desc.flags        = frag_flags_t'($urandom);
    return desc;
  endfunction

  // Take a free cell, from a given bank or any
  function automatic int take_cell(int bank);
    int b;
    int cell_id;
    b = bank;
    if (b < 0) begin
      b = $urandom_range(0, NumBanks - 1);
      for (int k = 0; k < NumBanks && pool[b].size() == 0; k++) begin
        b = (b + 1) % NumBanks;
      end
    end
    if (pool[b].size() == 0) begin
      $fatal(1, "cell pool of bank %0d is empty", b);
    end
    cell_id = pool[b].pop_front();
    return cell_id;
  endfunction

  function automatic int pool_size();
    int total;
    total = 0;
    for (int b = 0; b < NumBanks; b++) begin
      total += pool[b].size();
    end
    return total;
  endfunction

  function automatic void give_cell(int cell_id);
    pool[cell_id%NumBanks].push_back(cell_id);
  endfunction

  function automatic void queue_link(int port, int cell_id, int next, int job);
    link_item_t item;
    item.link.addr = to_cell(cell_id);
    item.link.next = to_cell(next);
    item.job = job;
    if (port >= NumPorts) begin
      $fatal(1, "link write queued on port %0d", port);
    end
    link_pending[cell_id]++;
    link_wr_queue[port].push_back(item);
  endfunction

  function automatic void queue_desc(int port, handle_t handle, desc_t desc, int job);
    desc_write_t item;
    item.handle = handle;
    item.desc   = desc;
    item.job    = job;
    desc_pending[port][handle]++;
    desc_wr_queue[port].push_back(item);
  endfunction

  // Build the chains of one fragment and queue its writes
  function automatic void add_fragment(Job job, int port, int count, int bank);
    int cells[$];
    desc_t desc;
    for (int k = 0; k < count; k++) begin
      cells.push_back(take_cell(bank));
    end
    for (int k = NumChains; k < count; k++) begin
      queue_link(port, cells[k-NumChains], cells[k], job.id);
      job.pending++;
    end
    job.frag_start.push_back(job.cells.size());
    job.frag_count.push_back(count);
    desc = random_desc();
    desc.cells = frag_cells_t'(count);
    for (int j = 0; j < NumChains && j < count; j++) begin
      desc.head[j] = to_cell(cells[j]);
    end
    queue_desc(port, job.handle, desc, job.id);
    job.pending++;
    foreach (cells[k]) begin
      job.cells.push_back(cells[k]);
      job.expect_free[cells[k]] = 1'b1;
      cell_owner[cells[k]] = job.id;
    end
  endfunction

  function automatic handle_t take_handle();
    int h;
    h = $urandom_range(0, NumHandles - 1);
    for (int k = 0; k < NumHandles && handle_busy[h]; k++) begin
      h = (h + 1) % NumHandles;
    end
    if (handle_busy[h]) begin
      $fatal(1, "no free handle");
    end
    handle_busy[h] = 1'b1;
    return handle_t'(h);
  endfunction

  // Create a walk job over the given ports with the given fragment sizes
  function automatic Job new_job(port_mask_t mask, int min_cells, int max_cells, int bank,
                                 bit hold);
    Job job;
    job = new();
    job.id = next_job_id++;
    job.handle = take_handle();
    job.mask = mask;
    job.cls = class_t'($urandom);
    job.hold = hold;
    job.release_walk = 1'b0;
    job.unreached = 0;
    job.bypassed = 0;
    jobs[job.id] = job;
    for (int p = 0; p < NumPorts; p++) begin
      if (mask[p]) begin
        add_fragment(job, p, $urandom_range(min_cells, max_cells), bank);
      end
    end
    submit_queue.push_back(job);
    return job;
  endfunction

  function automatic void note_job_write(int id);
    if (id >= 0) begin
      jobs[id].pending--;
    end
  endfunction

  // Look for a retired queue entry of a cell in the queue of its bank
  function automatic bit stale_entry_queued(cell_addr_t cell_id);
    bit found;
    found = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (b == int'(cell_id.bank)) begin
        found = queue_has_stale(b, cell_id.row);
      end
    end
    return found;
  endfunction

  // Observe the cycle that just ended
  always @(posedge clk) begin
    if (rst_n) begin
      observe();
    end
    cycle <= cycle + 1;
  end

  function automatic void observe();
    bank_mask_t buffer_banks;

    // Descriptor writes
    for (int p = 0; p < NumPorts; p++) begin
      if (desc_wr_valid[p] && desc_wr_ready[p]) begin
        ref_desc[p][desc_wr_handle[p]] = desc_wr[p];
        ref_desc_valid[p][desc_wr_handle[p]] = 1'b1;
        desc_pending[p][desc_wr_handle[p]]--;
        note_job_write(desc_wr_job[p]);
        if (desc_wr_wait[p] > desc_write_wait_max) begin
          desc_write_wait_max = desc_wr_wait[p];
        end
        desc_wr_wait[p] = -1;
        desc_writes_done++;
      end else if (desc_wr_valid[p]) begin
        desc_wr_wait[p]++;
        if (desc_wr_wait[p] > DescWriteBound) begin
          fail($sformatf("descriptor write of port %0d waits %0d cycles", p, desc_wr_wait[p]));
          desc_wr_wait[p] = -1000000;
        end
      end
    end

    // Descriptor reads and returns
    for (int d = 0; d < NumDescReaders; d++) begin
      if (desc_rd_valid[d] && desc_rd_ready[d]) begin
        if (!ref_desc_valid[desc_rd_port[d]][desc_rd_handle[d]]) begin
          fail($sformatf("reader %0d read an unwritten descriptor", d));
        end
        if (pending_rec[desc_rd_port[d]].back_valid &&
            pending_rec[desc_rd_port[d]].back_handle == desc_rd_handle[d]) begin
          fail($sformatf("reader %0d granted handle %0d of port %0d while it is pending", d,
                         desc_rd_handle[d], desc_rd_port[d]));
        end
        if (pending_rec[desc_rd_port[d]].front_valid) begin
          fail($sformatf("reader %0d granted bank %0d while a second descriptor is pending", d,
                         desc_rd_port[d]));
        end
        desc_expect[d].push_back(ref_desc[desc_rd_port[d]][desc_rd_handle[d]]);
        desc_rd_taken[d] = 1'b1;
      end else if (desc_rd_valid[d] && pending_rec[desc_rd_port[d]].back_valid &&
                   pending_rec[desc_rd_port[d]].back_handle == desc_rd_handle[d]) begin
        pending_refused++;
      end
      if (desc_return_valid[d]) begin
        checks++;
        if (desc_expect[d].size() == 0) begin
          fail($sformatf("reader %0d got a descriptor it did not read", d));
        end else begin
          desc_t expected;
          expected = desc_expect[d].pop_front();
          if (desc_return[d] !== expected) begin
            fail($sformatf("reader %0d descriptor %h, expected %h", d, desc_return[d], expected));
          end
          desc_reads_done++;
          spy_desc_reads += int'(d == SpyReader);
        end
      end
    end

    // Link writes
    for (int p = 0; p < NumPorts; p++) begin
      if (link_wr_valid[p] && link_wr_ready[p]) begin
        int cell_id;
        cell_id = int'(link_wr[p].addr);
        ref_link[cell_id] = link_wr[p].next;
        ref_link_valid[cell_id] = 1'b1;
        ref_link_error[cell_id] = 0;
        link_pending[cell_id]--;
        note_job_write(link_wr_job[p]);
        if (link_wr_wait[p] > link_write_wait_max) begin
          link_write_wait_max = link_wr_wait[p];
        end
        link_wr_wait[p] = -1;
        link_writes_done++;
      end else if (link_wr_valid[p]) begin
        link_wr_wait[p]++;
        if (link_wr_wait[p] > LinkWriteBound) begin
          fail($sformatf("link write of port %0d waits %0d cycles", p, link_wr_wait[p]));
          link_wr_wait[p] = -1000000;
        end
      end
    end

    // Buffer link reads due this cycle
    while (link_expect.size() > 0 && link_expect[0].due == cycle) begin
      link_expect_t item;
      link_read_t   got;
      item = link_expect.pop_front();
      got  = link_rd[item.slot];
      directed_due -= int'(item.directed);
      checks++;
      link_reads_checked++;
      if (item.error == 2) begin
        if (!got.uncorrectable || got.corrected) begin
          fail($sformatf("cell %h with a double error read as %p", item.cell_id, got));
        end
      end else if (got.next !== item.next || got.uncorrectable ||
                   got.corrected !== (item.error == 1)) begin
        fail($sformatf(
             "cell %h read as %p, expected next %h error %0d",
             item.cell_id,
             got,
             item.next,
             item.error
             ));
      end
      if (got.corrected) begin
        corrected_seen++;
      end
      if (got.uncorrectable) begin
        uncorrectable_seen++;
      end
    end

    // Count reads that meet an older, retired entry of their cell
    for (int s = 0; s < NumReadSlots; s++) begin
      if (link_rd_valid[s] && stale_entry_queued(link_rd_cell[s])) begin
        double_queued_reads++;
      end
    end

    // Count forwarded reads at the queue lookup, a cycle after the read
    for (int s = 0; s < NumReadSlots; s++) begin
      if (dut.u_link_store.stage_q[s][0].valid &&
          dut.u_link_store.lookup_hit[dut.u_link_store.stage_q[s][0].bank]) begin
        forwarded_reads++;
      end
    end

    // Blocked banks must stay unread by the buffer model
    buffer_banks = '0;
    for (int s = 0; s < NumReadSlots; s++) begin
      if (link_rd_valid[s]) begin
        buffer_banks[link_rd_cell[s].bank] = 1'b1;
      end
    end
    buffer_banks_history[cycle] = buffer_banks;
    for (int b = 0; b < NumBanks; b++) begin
      if (link_block[b]) begin
        block_cycles[b]++;
      end
    end
    link_block_last = link_block;
    if (dut.u_walker.walker_block_q != '0) begin
      walker_blocks++;
    end

    // Walker frees
    for (int s = 0; s < NumWalkerFrees; s++) begin
      if (free_valid[s]) begin
        int cell_id;
        cell_id = int'(free[s].addr);
        frees_seen++;
        checks++;
        if (buffer_banks_history.exists(
                cycle - 1
            ) && buffer_banks_history[cycle-1][free[s].addr.bank]) begin
          fail($sformatf("walker freed cell %h in a bank the buffer read", cell_id));
        end
        if (!cell_owner.exists(cell_id)) begin
          fail($sformatf("walker freed cell %h that no job owns", cell_id));
        end else begin
          Job job;
          bit taken;
          job = jobs[cell_owner[cell_id]];

          // The walker finishes one job before it frees a cell of the next
          if (walking == null) begin
            walking = job;
          end
          taken = 1'b0;
          foreach (inflight[k]) begin
            taken |= inflight[k] == job;
          end
          if (job != walking || !taken) begin
            fail($sformatf("walker freed cell %h of job %0d out of turn", cell_id, job.id));
          end
          if (free[s].held !== job.release_walk) begin
            fail($sformatf("walker freed cell %h of job %0d with held %b", cell_id, job.id,
                           free[s].held));
          end
          held_frees += int'(free[s].held);
          if (!job.expect_free.exists(cell_id)) begin
            fail($sformatf("walker freed cell %h after a broken link", cell_id));
          end
          if (job.freed.exists(cell_id)) begin
            fail($sformatf("walker freed cell %h twice", cell_id));
          end
          if (free[s].cls != job.cls) begin
            fail($sformatf("walker freed cell %h with class %0d", cell_id, free[s].cls));
          end
          job.freed[cell_id] = 1'b1;
          cell_owner.delete(cell_id);
          give_cell(cell_id);
        end
      end
    end
    if (&free_valid && free[0].addr.bank == free[1].addr.bank) begin
      fail("walker freed two cells of one bank in one cycle");
    end

    // Walker error counts
    for (int s = 0; s < NumWalkerFrees; s++) begin
      walker_corrected += int'(ecc_stat.corrected[s]);
      walker_uncorrectable += int'(ecc_stat.uncorrectable[s]);
    end

    // Walk jobs taken from both sources and finished
    if (dut.table_valid && dut.release_valid) begin
      both_waiting++;
    end
    if (walk_valid && walk_ready) begin
      inflight.push_back(submit_queue.pop_front());
      walk_taken = 1'b1;
    end
    if (release_valid && release_ready) begin
      inflight.push_back(release_queue.pop_front());
      release_taken = 1'b1;
    end
    if (walk_done_valid) begin
      int found;
      checks++;
      found = -1;
      foreach (inflight[k]) begin
        if (inflight[k].handle == walk_done.handle) begin
          found = k;
        end
      end
      if (found < 0) begin
        fail($sformatf("walk done for handle %0d, which no job in flight has", walk_done.handle));
      end else begin
        Job job;
        job = inflight[found];
        inflight.delete(found);
        if (walking != null && walking != job) begin
          fail($sformatf("walk of job %0d done while job %0d was freeing", job.id, walking.id));
        end
        walking = null;
        if (walk_done.held !== job.release_walk || int'(walk_done.unreached) != job.unreached) begin
          fail($sformatf("job %0d done with held %b unreached %0d, expected %b and %0d", job.id,
                         walk_done.held, walk_done.unreached, job.release_walk, job.unreached));
        end

        // A job waits behind at most two jobs of the other source
        if (job.bypassed > bypassed_max) begin
          bypassed_max = job.bypassed;
        end
        if (job.bypassed > 2) begin
          fail($sformatf("job %0d waited while %0d jobs of the other source were walked", job.id,
                         job.bypassed));
        end
        foreach (inflight[k]) begin
          if (inflight[k].release_walk != job.release_walk) begin
            inflight[k].bypassed++;
          end
        end
        if (job.release_walk) begin
          release_jobs_done++;
        end
        unreached_total += job.unreached;
        foreach (job.expect_free[cell_id]) begin
          if (!job.freed.exists(cell_id)) begin
            fail($sformatf("job %0d finished without freeing cell %h", job.id, cell_id));
          end
        end
        foreach (job.cells[k]) begin
          if (cell_owner.exists(job.cells[k])) begin
            cell_owner.delete(job.cells[k]);
            give_cell(job.cells[k]);
          end
        end
        handle_busy[job.handle] = 1'b0;
        jobs.delete(job.id);
        jobs_done++;
      end
    end

    if (cycle > CycleLimit) begin
      fail("cycle limit reached");
      finish_test();
    end
  endfunction

  // Drive the inputs for the cycle that has begun
  always @(negedge clk) begin
    if (rst_n) begin
      drive();
    end
  end

  function automatic bit readable(int cell_id);
    return ref_link_valid[cell_id] && link_pending[cell_id] == 0;
  endfunction

  function automatic void issue_read(int slot, int cell_id, bit directed);
    link_expect_t item;
    link_rd_valid[slot] = 1'b1;
    link_rd_cell[slot] = to_cell(cell_id);
    item.due = cycle + LinkReadLatency;
    item.slot = slot;
    item.cell_id = to_cell(cell_id);
    item.next = ref_link[cell_id];
    item.error = ref_link_error[cell_id];
    item.directed = directed;
    directed_due += int'(directed);
    link_expect.push_back(item);
  endfunction

  function automatic void drive();
    bank_mask_t used;

    // Descriptor writes
    for (int p = 0; p < NumPorts; p++) begin
      if (!desc_wr_valid[p] || desc_wr_wait[p] < 0) begin
        desc_wr_valid[p] = 1'b0;
        desc_wr_job[p]   = -1;
        if (desc_wr_queue[p].size() > 0 && $urandom_range(0, 99) < desc_write_rate) begin
          desc_write_t item;
          item              = desc_wr_queue[p].pop_front();
          desc_wr_valid[p]  = 1'b1;
          desc_wr_handle[p] = item.handle;
          desc_wr[p]        = item.desc;
          desc_wr_job[p]    = item.job;
          desc_wr_wait[p]   = 0;
        end
      end
    end

    // Descriptor reads
    for (int d = 0; d < NumDescReaders; d++) begin
      if (!desc_rd_valid[d] || desc_rd_taken[d]) begin
        desc_rd_valid[d] = 1'b0;
        desc_rd_taken[d] = 1'b0;
        if (desc_rd_queue[d].size() > 0 && $urandom_range(0, 99) < desc_read_rate) begin
          desc_read_t item;
          item = desc_rd_queue[d].pop_front();
          desc_rd_valid[d] = 1'b1;
          desc_rd_port[d] = item.port;
          desc_rd_handle[d] = item.handle;
        end
      end
    end

    // Link writes
    for (int p = 0; p < NumPorts; p++) begin
      if (!link_wr_valid[p] || link_wr_wait[p] < 0) begin
        link_wr_valid[p] = 1'b0;
        link_wr_job[p]   = -1;
        if (link_wr_queue[p].size() > 0) begin
          link_item_t item;
          item             = link_wr_queue[p].pop_front();
          link_wr_valid[p] = 1'b1;
          link_wr[p]       = item.link;
          link_wr_job[p]   = item.job;
          link_wr_wait[p]  = 0;
        end
      end
    end

    // Buffer reads in distinct banks, leaving the banks blocked in the last
    // cycle, since the buffer honours a block at its grant a cycle earlier
    link_rd_valid = '0;
    used = link_block_last;
    if (directed_reads.size() > 0) begin
      int cell_id;
      int slot;
      cell_id = int'(directed_reads[0]);
      slot = link_rd_valid[0] ? 1 : 0;
      if (!used[cell_id%NumBanks] && readable(cell_id)) begin
        void'(directed_reads.pop_front());
        issue_read(slot, cell_id, 1'b1);
        used[cell_id%NumBanks] = 1'b1;
      end
    end
    if (hammer_enable && !used[hammer_bank]) begin
      for (int k = 0; k < 4; k++) begin
        int cell_id;
        cell_id = hammer_cells[$urandom_range(0, hammer_cells.size()-1)];
        if (readable(cell_id)) begin
          issue_read(link_rd_valid[0] ? 1 : 0, cell_id, 1'b0);
          used[hammer_bank] = 1'b1;
          break;
        end
      end
    end
    for (int s = 0; s < NumReadSlots; s++) begin
      if (!link_rd_valid[s] && $urandom_range(0, 99) < random_read_rate) begin
        int cell_id;
        cell_id = link_test_cells[$urandom_range(0, link_test_cells.size()-1)];
        if (!used[cell_id%NumBanks] && readable(cell_id)) begin
          issue_read(s, cell_id, 1'b0);
          used[cell_id%NumBanks] = 1'b1;
        end
      end
    end

    // Walk jobs once their writes are in
    if (!walk_valid || walk_taken) begin
      walk_valid = 1'b0;
      walk_taken = 1'b0;
      if (submit_queue.size() > 0 && submit_queue[0].pending == 0 && !submit_queue[0].hold) begin
        walk_valid = 1'b1;
        walk.handle = submit_queue[0].handle;
        walk.ports = submit_queue[0].mask;
        walk.cls = submit_queue[0].cls;
        walk.held = 1'b0;
      end
    end
    if (!release_valid || release_taken) begin
      release_valid = 1'b0;
      release_taken = 1'b0;
      if (release_queue.size() > 0 && release_queue[0].pending == 0 && !release_queue[0].hold) begin
        release_valid = 1'b1;
        release_job.handle = release_queue[0].handle;
        release_job.ports = release_queue[0].mask;
        release_job.cls = release_queue[0].cls;
        release_job.held = 1'b1;
      end
    end
  endfunction

  // Peek at the link queues for retired entries
  for (genvar b = 0; b < NumBanks; b++) begin : gen_queue_peek
    function automatic bit has_stale(row_t row);
      for (int e = 0; e < 8; e++) begin
        if (dut.u_link_store.gen_bank[b].u_queue.occupied_q[e] &&
            !dut.u_link_store.gen_bank[b].u_queue.live_q[e] &&
            dut.u_link_store.gen_bank[b].u_queue.row_q[e] == row) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  end

  function automatic bit queue_has_stale(int bank, row_t row);
    case (bank)
      0: return gen_queue_peek[0].has_stale(row);
      1: return gen_queue_peek[1].has_stale(row);
      2: return gen_queue_peek[2].has_stale(row);
      3: return gen_queue_peek[3].has_stale(row);
      4: return gen_queue_peek[4].has_stale(row);
      5: return gen_queue_peek[5].has_stale(row);
      6: return gen_queue_peek[6].has_stale(row);
      default: return gen_queue_peek[7].has_stale(row);
    endcase
  endfunction

  // Flip bits of a link word through the RAM model
  for (genvar b = 0; b < NumBanks; b++) begin : gen_backdoor
    task automatic flip(int row, logic [31:0] mask);
`ifdef EVB_BUILD_REDUCED
      dut.u_link_store.gen_bank[b].u_ram.gen_flops.memory_q[row] ^= mask[14:0];
`elsif EVB_BUILD_FORMAL
      dut.u_link_store.gen_bank[b].u_ram.gen_flops.memory_q[row] ^= mask[9:0];
`else
      if (row < 2048) begin
        dut.u_link_store.gen_bank[b].u_ram.gen_macros.gen_row[0].gen_column[0].gen_2048x39.macro.memory_q[row] ^= {
          18'b0, mask[20:0]
        };
      end else begin
        dut.u_link_store.gen_bank[b].u_ram.gen_macros.gen_row[1].gen_column[0].gen_2048x39.macro.memory_q[row-2048] ^= {
          18'b0, mask[20:0]
        };
      end
`endif
    endtask
  end

  // Size the link code as the SECDED encoder does
  function automatic int link_code_width();
    int checks;
    checks = 3;
    while ((2 ** (checks - 1)) - checks < CellW) begin
      checks++;
    end
    return CellW + checks;
  endfunction

  localparam int LinkCodeW = link_code_width();

  task automatic flip_bits(int cell_id, int count);
    logic [31:0] mask;
    int first;
    int second;
    first  = $urandom_range(0, LinkCodeW - 1);
    second = first;
    while (second == first) begin
      second = $urandom_range(0, LinkCodeW - 1);
    end
    mask = 32'(1) << first;
    if (count == 2) begin
      mask |= 32'(1) << second;
    end
    case (cell_id % NumBanks)
      0: gen_backdoor[0].flip(cell_id / NumBanks, mask);
      1: gen_backdoor[1].flip(cell_id / NumBanks, mask);
      2: gen_backdoor[2].flip(cell_id / NumBanks, mask);
      3: gen_backdoor[3].flip(cell_id / NumBanks, mask);
      4: gen_backdoor[4].flip(cell_id / NumBanks, mask);
      5: gen_backdoor[5].flip(cell_id / NumBanks, mask);
      6: gen_backdoor[6].flip(cell_id / NumBanks, mask);
      default: gen_backdoor[7].flip(cell_id / NumBanks, mask);
    endcase
    ref_link_error[cell_id] = count;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until every queued stimulus has been taken and answered
  task automatic wait_quiet(string what, int bound);
    int waited;
    waited = 0;
    forever begin
      bit busy;
      @(negedge clk);
      busy = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        busy |= desc_wr_queue[p].size() > 0 || desc_wr_valid[p];
        busy |= link_wr_queue[p].size() > 0 || link_wr_valid[p];
      end
      for (int d = 0; d < NumDescReaders; d++) begin
        busy |= desc_rd_queue[d].size() > 0 || desc_rd_valid[d] || desc_expect[d].size() > 0;
      end
      busy |= directed_reads.size() > 0 || directed_due > 0;
      busy |= submit_queue.size() > 0 || release_queue.size() > 0 || inflight.size() > 0;
      if (!busy) begin
        break;
      end
      waited++;
      if (waited > bound) begin
        fail($sformatf("%s did not finish within %0d cycles", what, bound));
        $display("  waiting: %0d to submit (pending %0d), %0d in flight, %0d reads due, idle %b",
                 submit_queue.size(), submit_queue.size() > 0 ? submit_queue[0].pending : 0,
                 inflight.size(), link_expect.size(), idle);
        for (int p = 0; p < NumPorts; p++) begin
          if (desc_wr_queue[p].size() > 0 || desc_wr_valid[p] || link_wr_queue[p].size() > 0 ||
              link_wr_valid[p]) begin
            $display("  port %0d: %0d descriptor writes, %0d link writes queued", p,
                     desc_wr_queue[p].size(), link_wr_queue[p].size());
          end
        end
        finish_test();
      end
    end
  endtask

  task automatic wait_idle(string what, int bound);
    int waited;
    waited = 0;
    while (!idle) begin
      @(negedge clk);
      waited++;
      if (waited > bound) begin
        fail($sformatf("%s: store not idle within %0d cycles", what, bound));
        finish_test();
      end
    end
  endtask

  // Clear the reference after a reset, when queued links are lost
  function automatic void clear_reference();
    for (int p = 0; p < NumPorts; p++) begin
      for (int h = 0; h < NumHandles; h++) begin
        ref_desc_valid[p][h] = 1'b0;
        desc_pending[p][h]   = 0;
      end
      desc_wr_queue[p].delete();
      link_wr_queue[p].delete();
      desc_wr_wait[p] = -1;
      link_wr_wait[p] = -1;
      desc_wr_job[p]  = -1;
      link_wr_job[p]  = -1;
    end
    for (int d = 0; d < NumDescReaders; d++) begin
      desc_rd_queue[d].delete();
      desc_expect[d].delete();
    end
    for (int c = 0; c < NumCells; c++) begin
      ref_link_valid[c] = 1'b0;
      ref_link_error[c] = 0;
      link_pending[c]   = 0;
    end
    directed_reads.delete();
    link_expect.delete();
    directed_due = 0;
    link_block_last = '0;
    desc_wr_valid = '0;
    desc_rd_valid = '0;
    link_wr_valid = '0;
    link_rd_valid = '0;
    walk_valid = 1'b0;
    release_valid = 1'b0;
  endfunction

  function automatic void finish_test();
    $display("summary: %0d checks, %0d errors", checks, errors);
    $display("  descriptor writes %0d, reads %0d, longest write wait %0d cycles", desc_writes_done,
             desc_reads_done, desc_write_wait_max);
    $display("  link writes %0d, reads checked %0d, forwarded %0d, longest write wait %0d cycles",
             link_writes_done, link_reads_checked, forwarded_reads, link_write_wait_max);
    $display("  walk jobs %0d, cells freed %0d, walker bank blocks %0d", jobs_done, frees_seen,
             walker_blocks);
    $display(
        "  buffer reads corrected %0d, uncorrectable %0d; walker corrected %0d, uncorrectable %0d",
        corrected_seen, uncorrectable_seen, walker_corrected, walker_uncorrectable);
    $display("  release walks %0d, held frees %0d, cells unreached %0d", release_jobs_done,
             held_frees, unreached_total);
    $display("  cycles with both job sources waiting %0d, most jobs of the other source ahead %0d",
             both_waiting, bypassed_max);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  endfunction

  // Phases
  task automatic phase_descriptors();
    int handles;
    handles = (NumHandles < 64) ? NumHandles : 64;
    $display("phase: descriptor writes from every port, %0d handles each", handles);
    desc_write_rate = 70;
    for (int h = 0; h < handles; h++) begin
      for (int p = 0; p < NumPorts; p++) begin
        queue_desc(p, handle_t'(h), random_desc(), -1);
      end
    end
    wait_quiet("descriptor writes", 20000);

    $display("phase: reads by four egresses and the spy beside writes to other handles");
    desc_read_rate = 80;
    for (int d = 0; d < NumDescReaders; d++) begin
      for (int k = 0; k < 400; k++) begin
        desc_read_t item;
        item.port   = port_t'($urandom_range(0, NumPorts - 1));
        item.handle = handle_t'($urandom_range(0, handles / 2 - 1));
        desc_rd_queue[d].push_back(item);
      end
    end
    for (int k = 0; k < 300; k++) begin
      queue_desc($urandom_range(0, NumPorts - 1), handle_t'($urandom_range(
                 handles / 2, NumHandles - 1)), random_desc(), -1);
    end
    wait_quiet("descriptor reads", 20000);

    $display("phase: four egresses and the spy hammer one bank while its port writes");
    desc_read_rate  = 100;
    desc_write_rate = 100;
    for (int d = 0; d < NumDescReaders; d++) begin
      for (int k = 0; k < 200; k++) begin
        desc_read_t item;
        item.port   = port_t'(NumPorts - 1);
        item.handle = handle_t'($urandom_range(0, handles / 2 - 1));
        desc_rd_queue[d].push_back(item);
      end
    end
    for (int k = 0; k < 60; k++) begin
      queue_desc(NumPorts - 1, handle_t'($urandom_range(handles / 2, NumHandles - 1)),
                 random_desc(), -1);
    end
    wait_quiet("descriptor hammer", 20000);
    $display("  longest descriptor write wait %0d cycles, spy reads %0d", desc_write_wait_max,
             spy_desc_reads);
    if (spy_desc_reads == 0) begin
      fail("the spy read no descriptor");
    end
  endtask

  // Hold reads of closed descriptors until their port writes them
  task automatic phase_pending();
    int port;
    handle_t first;
    handle_t second;
    handle_t other;
    int waited;
    $display("phase: reads of descriptors closed and not yet written");
    desc_read_rate = 100;
    desc_write_rate = 100;
    for (int round = 0; round < 8; round++) begin
      port = $urandom_range(0, NumPorts - 1);
      first = handle_t'($urandom_range(0, 9));
      second = handle_t'($urandom_range(10, 19));
      other = handle_t'($urandom_range(20, 31));
      pending_refused = 0;

      // Both records pending: the whole bank waits
      pending_rec[port] = '{back_valid: 1'b1, back_handle: first, front_valid: 1'b1,
                            front_handle: second};
      for (int d = 0; d < NumDescReaders; d++) begin
        desc_read_t item;
        item.port = port_t'(port);
        item.handle = (d % 3 == 0) ? first : ((d % 3 == 1) ? second : other);
        desc_rd_queue[d].push_back(item);
      end
      wait_cycles($urandom_range(5, 20));

      // The second moves up: only the first handle waits
      pending_rec[port].front_valid = 1'b0;
      wait_cycles($urandom_range(5, 20));

      // Write the first descriptor and clear it from the cycle after the write
      queue_desc(port, first, random_desc(), -1);
      waited = 0;
      while (desc_pending[port][first] != 0) begin
        wait_cycles(1);
        waited++;
        if (waited > DescWriteBound) begin
          fail("pending descriptor never written");
          break;
        end
      end
      pending_rec[port] = '0;
      wait_quiet("pending reads", 2000);
      if (pending_refused == 0) begin
        fail($sformatf("no read of pending handle %0d of port %0d was refused", first, port));
      end
    end
  endtask

  task automatic phase_links();
    int writes;
    writes = 0;
    $display("phase: link writes from every port with reads alongside");
    random_read_rate = 60;
    while (writes < 4000) begin
      @(negedge clk);
      for (int p = 0; p < NumPorts; p++) begin
        if (link_wr_queue[p].size() < 2 && $urandom_range(0, 99) < 30) begin
          int cell_id;
          cell_id = link_test_cells[$urandom_range(0, link_test_cells.size()-1)];
          if (link_pending[cell_id] == 0) begin
            queue_link(p, cell_id, $urandom_range(0, NumCells - 1), -1);
            writes++;
            if ($urandom_range(0, 99) < 40) begin
              directed_reads.push_back(to_cell(cell_id));
            end
          end
        end
      end
    end
    wait_quiet("link traffic", 20000);
    wait_idle("link traffic", DrainBound);
    $display("  reads checked %0d, forwarded from the queues %0d", link_reads_checked,
             forwarded_reads);
    if (forwarded_reads == 0) begin
      fail("no read was forwarded from a link queue");
    end
  endtask

  task automatic phase_aging();
    int base_blocks;
    int drained_after;
    Job job;
    hammer_bank = bank_t'($urandom_range(0, NumBanks - 1));
    $display("phase: reads hammer link bank %0d while writes wait there", hammer_bank);
    random_read_rate = 0;
    hammer_cells.delete();
    foreach (link_test_cells[k]) begin
      if (link_test_cells[k] % NumBanks == hammer_bank) begin
        hammer_cells.push_back(link_test_cells[k]);
      end
    end
    foreach (hammer_cells[k]) begin
      queue_link(k % NumPorts, hammer_cells[k], $urandom_range(0, NumCells - 1), -1);
    end
    wait_quiet("hammer preload", 20000);
    wait_idle("hammer preload", DrainBound);

    base_blocks   = block_cycles[hammer_bank];
    hammer_enable = 1'b1;
    wait_cycles(20);
    for (int round = 0; round < 4; round++) begin
      foreach (hammer_cells[k]) begin
        if (k % 2 == round % 2) begin
          queue_link((k + round) % NumPorts, hammer_cells[k], $urandom_range(0, NumCells - 1), -1);
        end
      end
      wait_cycles(10);
    end

    $display("  rewrite cells twice in a row and read them while both writes are queued");
    for (int k = 0; k < 8; k++) begin
      queue_link(k % NumPorts, hammer_cells[k], $urandom_range(0, NumCells - 1), -1);
      queue_link(k % NumPorts, hammer_cells[k], $urandom_range(0, NumCells - 1), -1);
      directed_reads.push_back(to_cell(hammer_cells[k]));
    end
    wait_quiet("double rewrite", 20000);
    $display("  reads with two queued writes of one cell %0d", double_queued_reads);
    if (double_queued_reads == 0) begin
      fail("no read met two queued writes of its cell");
    end

    $display("  walker job with every cell in the hammered bank");
    job = new_job(port_mask_t'(1), 9, 9, int'(hammer_bank), 1'b0);
    wait_quiet("hammer traffic", 20000);
    drained_after = 0;
    while (!idle) begin
      @(negedge clk);
      drained_after++;
      if (drained_after > DrainBound) begin
        fail("hammered queue did not drain");
        break;
      end
    end
    hammer_enable = 1'b0;
    $display("  bank %0d blocked for %0d cycles, drained %0d cycles after the last write",
             hammer_bank, block_cycles[hammer_bank] - base_blocks, drained_after);
    if (block_cycles[hammer_bank] == base_blocks) begin
      fail("link_block_o never rose for the hammered bank");
    end

    $display("  read back every hammered cell");
    foreach (hammer_cells[k]) begin
      directed_reads.push_back(to_cell(hammer_cells[k]));
    end
    wait_quiet("hammer read-back", 20000);
  endtask

  task automatic phase_ecc();
    int targets[$];
    int corrected_before;
    int uncorrectable_before;
    int walker_corrected_before;
    int walker_uncorrectable_before;
    Job job;
    $display("phase: single and double errors in the link RAM");
    wait_idle("before injection", DrainBound);
    corrected_before = corrected_seen;
    uncorrectable_before = uncorrectable_seen;
    while (targets.size() < 24) begin
      int cell_id;
      cell_id = link_test_cells[$urandom_range(0, link_test_cells.size()-1)];
      if (readable(cell_id) && ref_link_error[cell_id] == 0) begin
        targets.push_back(cell_id);
        flip_bits(cell_id, (targets.size() % 2) + 1);
      end
    end
    foreach (targets[k]) begin
      directed_reads.push_back(to_cell(targets[k]));
    end
    wait_quiet("error reads", 20000);
    $display("  corrected %0d, uncorrectable %0d", corrected_seen - corrected_before,
             uncorrectable_seen - uncorrectable_before);
    if (corrected_seen - corrected_before != 12 || uncorrectable_seen - uncorrectable_before != 12) begin
      fail("error counts differ from the injected errors");
    end

    $display("  rewrite the damaged words, then read them through the queues");
    foreach (targets[k]) begin
      queue_link(k % NumPorts, targets[k], $urandom_range(0, NumCells - 1), -1);
      directed_reads.push_back(to_cell(targets[k]));
    end
    wait_quiet("rewrite", 20000);

    $display("  walker meets a corrected and an uncorrectable link");
    walker_corrected_before = walker_corrected;
    walker_uncorrectable_before = walker_uncorrectable;
    job = new_job(port_mask_t'(1), 9, 9, -1, 1'b1);
    wait_cycles(5);
    while (job.pending != 0) begin
      @(negedge clk);
    end
    wait_idle("walker error setup", DrainBound);
    // Cell 0 links to cell 4; cell 1 links to cell 5, which then leaks
    flip_bits(job.cells[0], 1);
    flip_bits(job.cells[1], 2);
    job.expect_free.delete(job.cells[5]);
    job.unreached = 1;
    job.hold = 1'b0;
    wait_quiet("walker error job", WalkerBound);
    if (walker_corrected - walker_corrected_before != 1 ||
        walker_uncorrectable - walker_uncorrectable_before != 1) begin
      fail($sformatf(
           "walker error counts %0d and %0d, expected 1 and 1",
           walker_corrected - walker_corrected_before,
           walker_uncorrectable - walker_uncorrectable_before
           ));
    end
  endtask

  task automatic phase_walker(int count);
    $display("phase: %0d walk jobs over chains of 0 to 9 cells, reads alongside", count);
    random_read_rate = 50;
    for (int k = 0; k < count; k++) begin
      port_mask_t mask;
      int wide;
      mask = '0;
      wide = $urandom_range(0, 99);
      for (int p = 0; p < NumPorts; p++) begin
        mask[p] = (wide < 20) ? 1'b1 : ($urandom_range(0, 99) < 15);
      end
      if (mask == '0) begin
        mask[$urandom_range(0, NumPorts-1)] = 1'b1;
      end
      while (pool_size() < int'(NumPorts) * 40 + 64) begin
        @(negedge clk);
      end
      if ($urandom_range(0, 99) < 10) begin
        void'(new_job(mask, 10, 40, -1, 1'b0));
      end else begin
        void'(new_job(mask, 0, 9, -1, 1'b0));
      end
      while (submit_queue.size() > 2) begin
        @(negedge clk);
      end
      if (k % 50 == 49) begin
        $display("  %0d jobs queued, %0d done, %0d cells freed", k + 1, jobs_done, frees_seen);
      end
    end
    wait_quiet("walk jobs", 200000);
    wait_idle("walk jobs", DrainBound);
    $display("  %0d jobs done, %0d cells freed", jobs_done, frees_seen);
  endtask

  // Break the link of one cell in a chain of a held job. The cells behind it in its chain cannot be
  // reached and stay with the job.
  task automatic break_link(Job job, int frag, int index);
    int start;
    int count;
    start = job.frag_start[frag];
    count = job.frag_count[frag];
    flip_bits(job.cells[start+index], 2);
    for (int k = index + NumChains; k < count; k += NumChains) begin
      job.expect_free.delete(job.cells[start+k]);
      job.unreached++;
    end
  endtask

  task automatic phase_release(int count);
    Job batch[$];
    int uncorrectable_before;
    int broken;
    int release_before;
    int unreached_before;
    $display("phase: %0d release walks beside discard walks, some over broken links", count);
    random_read_rate = 30;
    uncorrectable_before = walker_uncorrectable;
    release_before = release_jobs_done;
    unreached_before = unreached_total;
    broken = 0;
    for (int k = 0; k < count; k++) begin
      port_mask_t mask;
      Job job;
      mask = '0;
      for (int p = 0; p < NumPorts; p++) begin
        mask[p] = ($urandom_range(0, 99) < 30);
      end
      if (mask == '0) begin
        mask[$urandom_range(0, NumPorts-1)] = 1'b1;
      end
      while (pool_size() < int'(NumPorts) * 24 + 64 ||
             submit_queue.size() + release_queue.size() > 12) begin
        @(negedge clk);
      end

      if (k % 50 == 49) begin
        $display("  %0d release walks queued, %0d done, %0d jobs in flight", k + 1,
                 release_jobs_done - release_before, inflight.size());
      end

      // Hold a release walk and a discard walk until their writes are in
      job = new_job(mask, 0, 20, -1, 1'b1);
      void'(submit_queue.pop_back());
      job.release_walk = 1'b1;
      release_queue.push_back(job);
      batch.push_back(job);
      batch.push_back(new_job(mask, 0, 12, -1, 1'b1));
      while (batch.size() >= 6) begin
        bit ready;
        @(negedge clk);
        ready = 1'b1;
        foreach (batch[j]) begin
          ready &= batch[j].pending == 0;
        end
        if (ready) begin
          // Break links only once they are in the link RAM, which is written a few cycles after
          // the queues drain
          while (!dut.links_empty) begin
            @(negedge clk);
          end
          wait_cycles(4);
          foreach (batch[j]) begin
            if (batch[j].release_walk) begin
              for (int f = 0; f < batch[j].frag_count.size(); f++) begin
                if (batch[j].frag_count[f] > NumChains && $urandom_range(0, 99) < 40) begin
                  int first;
                  first = $urandom_range(0, batch[j].frag_count[f] - NumChains - 1);
                  break_link(batch[j], f, first);
                  broken++;
                  if (batch[j].frag_count[f] > NumChains + 1 && $urandom_range(0, 1) == 1) begin
                    int second;
                    second = first + 1 + $urandom_range(0, NumChains - 2);
                    if (second + NumChains < batch[j].frag_count[f]) begin
                      break_link(batch[j], f, second);
                      broken++;
                    end
                  end
                end
              end
            end
          end

          // Let both sources go at once
          foreach (batch[j]) begin
            batch[j].hold = 1'b0;
          end
          batch.delete();
        end
      end
    end
    foreach (batch[j]) begin
      batch[j].hold = 1'b0;
    end
    wait_quiet("release walks", 400000);
    wait_idle("release walks", DrainBound);
    $display("  %0d release walks, %0d broken links, %0d cells unreached",
             release_jobs_done - release_before, broken, unreached_total - unreached_before);
    if (release_jobs_done - release_before != count) begin
      fail("release walks missing");
    end
    if (walker_uncorrectable - uncorrectable_before != broken) begin
      fail($sformatf("walker counted %0d uncorrectable links, %0d were broken",
                     walker_uncorrectable - uncorrectable_before, broken));
    end
    if (broken == 0 || unreached_total == unreached_before) begin
      fail("no release walk met a broken link");
    end
    if (both_waiting == 0) begin
      fail("the two job sources never waited together");
    end
  endtask

  task automatic phase_walker_rate();
    Job job;
    longint start;
    int cells;
    real rate;
    $display("phase: walker rate on one job of 40-cell fragments from every port");
    random_read_rate = 0;
    wait_idle("before the rate job", DrainBound);
    job = new_job('1, 40, 40, -1, 1'b1);
    while (job.pending != 0) begin
      @(negedge clk);
    end
    cells = job.cells.size();
    start = cycle;
    job.hold = 1'b0;
    wait_quiet("rate job", WalkerBound * 4);
    rate = real'(cells) / real'(cycle - start);
    $display("  %0d cells freed in %0d cycles, %0.2f cells per cycle", cells, cycle - start, rate);
    if (rate < 1.0) begin
      fail("walker frees fewer than one cell per cycle on long chains");
    end
  endtask

  task automatic phase_reset();
    $display("phase: reset under traffic, then an access in the first cycle after it");
    random_read_rate = 60;
    for (int k = 0; k < 40; k++) begin
      queue_link(k % NumPorts, link_test_cells[k], $urandom_range(0, NumCells - 1), -1);
      queue_desc(k % NumPorts, handle_t'(k % NumHandles), random_desc(), -1);
    end
    wait_cycles(6);
    rst_n = 1'b0;
    wait_cycles(3);
    clear_reference();
    random_read_rate = 0;
    for (int c = 0; c < NumCells; c++) begin
      cell_owner.delete(c);
    end
    @(posedge clk);
    #0.2;
    if (!idle) begin
      fail("store not idle in reset");
    end
    rst_n = 1'b1;
    queue_link(0, link_test_cells[0], 5, -1);
    queue_desc(0, handle_t'(1), random_desc(), -1);
    directed_reads.push_back(to_cell(link_test_cells[0]));
    wait_quiet("first access after reset", 200);
    begin
      desc_read_t item;
      item.port   = '0;
      item.handle = handle_t'(1);
      desc_rd_queue[0].push_back(item);
    end
    wait_quiet("read after reset", 200);
    if (!idle) begin
      wait_idle("after reset", DrainBound);
    end
  endtask

  initial begin
    int seed;
    int walk_jobs;
    int release_jobs;
    if (!$value$plusargs("releases=%d", release_jobs)) begin
      release_jobs = 120;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    walk_jobs = (NumPorts > 4) ? 400 : 600;
    if (!$value$plusargs("jobs=%d", walk_jobs)) begin
      walk_jobs = (NumPorts > 4) ? 400 : 600;
    end

    // Start with every input quiet and split the cells
    cycle = 0;
    errors = 0;
    checks = 0;
    next_job_id = 0;
    directed_due = 0;
    double_queued_reads = 0;
    desc_writes_done = 0;
    desc_reads_done = 0;
    spy_desc_reads = 0;
    desc_write_wait_max = 0;
    link_writes_done = 0;
    link_write_wait_max = 0;
    link_reads_checked = 0;
    forwarded_reads = 0;
    walker_blocks = 0;
    frees_seen = 0;
    jobs_done = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    walker_corrected = 0;
    walker_uncorrectable = 0;
    walk_taken = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      block_cycles[b] = 0;
    end
    for (int d = 0; d < NumDescReaders; d++) begin
      desc_rd_taken[d] = 1'b0;
    end
    for (int h = 0; h < NumHandles; h++) begin
      handle_busy[h] = 1'b0;
    end
    desc_wr_valid = '0;
    pending_rec = '0;
    desc_wr_handle = '0;
    desc_wr = '0;
    desc_rd_valid = '0;
    desc_rd_port = '0;
    desc_rd_handle = '0;
    link_wr_valid = '0;
    link_wr = '0;
    link_rd_valid = '0;
    link_rd_cell = '0;
    link_block_last = '0;
    walk_valid = 1'b0;
    walk = '0;
    release_valid = 1'b0;
    release_job = '0;
    release_taken = 1'b0;
    walking = null;
    held_frees = 0;
    release_jobs_done = 0;
    unreached_total = 0;
    bypassed_max = 0;
    both_waiting = 0;
    desc_read_rate = 80;
    desc_write_rate = 80;
    random_read_rate = 0;
    hammer_enable = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      desc_wr_wait[p] = -1;
      link_wr_wait[p] = -1;
      desc_wr_job[p]  = -1;
      link_wr_job[p]  = -1;
    end
    for (int c = 0; c < NumCells; c++) begin
      ref_link_valid[c] = 1'b0;
      ref_link_error[c] = 0;
      link_pending[c]   = 0;
      if (c < int'(LinkTestCells)) begin
        link_test_cells.push_back(c);
      end else begin
        pool[c%NumBanks].push_back(c);
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      pool[b].shuffle();
    end

    $display("frag store test: %0d ports, %0d handles, %0d cells, link code %0d bits", NumPorts,
             NumHandles, NumCells, LinkCodeW);
    rst_n = 1'b0;
    wait_cycles($urandom_range(2, 6));
    rst_n = 1'b1;
    wait_cycles(2);
    if (!idle) begin
      fail("store not idle after reset");
    end

    phase_descriptors();
    phase_pending();
    phase_links();
    phase_aging();
    phase_ecc();
    phase_walker(walk_jobs);
    phase_release(release_jobs);
    phase_walker_rate();
    phase_reset();
    finish_test();
  end

endmodule
