// Buffer and allocator testbench

module tb_evb_buffer;
  import evb_pkg::*;

  localparam int unsigned CodeWordW = 72;
  localparam int unsigned CodeWords = CellDataW / 64;
  localparam int unsigned CellCodeW = CodeWords * CodeWordW;
  localparam int unsigned LinkLatency = LinkReadLatency;

  // A read reaches the bank two cycles after its grant, and the bank output
  // holds its data RamReadLatency cycles later; errors are forced there.
  localparam int unsigned InjectDelay = 2 + RamReadLatency;

  // A free is due within this many cycles of the grant
  localparam int unsigned FreeWindow = 4;

  // Write wait bound with one writable bank: four refused offers before the
  // guard, three cells staged ahead, and the address return
  localparam int unsigned GuardWaitBound = 4 + 3 + 2;

  // Cycles from a grant to the link and the data of its cell
  localparam int unsigned ReturnCycles = 6;
  localparam int unsigned LinkCycles = ReturnCycles - 1;

  localparam int WatchdogCycles = 400000;

  typedef logic [CellCodeW-1:0] cell_code_t;

  typedef enum int {
    InjectNone   = 0,
    InjectSingle = 1,
    InjectDouble = 2
  } inject_e;

  typedef struct {
    int         addr;
    cell_data_t data;
    cell_addr_t next;
    bit         link_unc;
    bit         chain_end;
    bit         keep;
    inject_e    inject;
    int         inject_word;
    int         issue_cycle;
  } expect_t;

  typedef struct {
    int     due;
    int     addr;
    class_t cls;
  } free_expect_t;

  typedef struct {
    int         due;
    int         slot;
    link_read_t value;
  } link_expect_t;

  typedef struct {
    int         due;
    cell_addr_t addr;
    link_read_t value;
  } link_issue_t;

  typedef struct {
    int         due;
    int         bank;
    cell_code_t mask;
  } inject_t;

  // Clock and reset
  logic clk;
  logic rst_ni;
  int cycle;

  // Ports
  port_mask_t wr_valid;
  cell_data_t [NumPorts-1:0] wr_data;
  port_mask_t wr_ready;
  port_mask_t wr_addr_valid;
  cell_addr_t [NumPorts-1:0] wr_addr;

  // Allocation
  bank_mask_t avail;
  row_t [NumBanks-1:0] alloc_row;
  bank_count_t [NumBanks-1:0] bank_free;
  bank_mask_t take;

  // Egress reads
  logic [NumDests-1:0][NumReadSlots-1:0] rd_valid;
  cell_read_t [NumDests-1:0][NumReadSlots-1:0] rd;
  logic [NumDests-1:0][NumReadSlots-1:0] rd_ready;
  logic [NumDests-1:0][NumReadSlots-1:0] link_valid;
  cell_link_t [NumDests-1:0][NumReadSlots-1:0] link;
  logic [NumDests-1:0][NumReadSlots-1:0] ret_valid;
  cell_return_t [NumDests-1:0][NumReadSlots-1:0] ret;

  // Spy reads
  logic spy_rd_valid;
  cell_read_t spy_rd;
  logic spy_rd_ready;
  logic spy_link_valid;
  cell_link_t spy_link;
  logic spy_ret_valid;
  cell_return_t spy_ret;

  // Links
  logic [NumReadSlots-1:0] link_rd_valid;
  cell_addr_t [NumReadSlots-1:0] link_rd_cell;
  link_read_t [NumReadSlots-1:0] link_rd;
  bank_mask_t link_block;

  // Frees
  logic [NumReadSlots-1:0] buf_free_valid;
  cell_free_t [NumReadSlots-1:0] buf_free;
  logic [NumWalkerFrees-1:0] walk_free_valid;
  cell_addr_t [NumWalkerFrees-1:0] walk_free_cell;
  logic [NumFreeSlots-1:0] free_valid;
  cell_addr_t [NumFreeSlots-1:0] free_cell;

  // Allocator status
  logic leak_check;
  logic leak;
  cell_count_t leak_cells;
  cell_count_t free_cells;
  cell_count_t allocated_cells;
  logic alloc_idle;
  logic [2:0] double_free;
  ecc_stat_t ecc_stat;

  // Reference model
  cell_data_t ref_data[int];
  bit ref_alloc[int];
  int readable[$];
  int held[$];
  cell_data_t pend_data[NumPorts][$];
  int pend_cycle[NumPorts][$];
  int offer_cycle[NumPorts];
  expect_t exp_q[NumDests][$];
  expect_t link_exp_q[NumDests][$];
  int link_cycle_q[NumDests][$];
  free_expect_t free_q[$];
  link_expect_t link_q[$];
  link_issue_t issue_q[$];
  inject_t inject_q[$];
  bit fired_wr[NumPorts];
  int fired_rd[NumDests];
  bit fired_spy;
  expect_t spy_exp_q[$];
  expect_t spy_link_exp_q[$];
  int spy_link_cycle_q[$];
  bit forced[NumBanks];
  cell_code_t force_value[NumBanks];

  // Knobs
  bit models_on;
  port_mask_t write_ports;
  int write_pct;
  int write_budget;
  int read_pct;
  int read_bank;
  int walk_pct;
  int walk_skip_bank;
  bit hold_written;
  int inject_pct;
  int block_pct;
  int unc_pct;
  int keep_pct;
  int kept_reads;
  int spy_pct;
  int spy_block_pct;
  int spy_inject_pct;
  int spy_unc_pct;
  bit spy_bound_check;

  // Results
  int errors;
  int checks;
  int writes_done;
  int reads_done;
  int walks_done;
  int accept_wait_max;
  int addr_wait_max;
  longint addr_wait_sum;
  int return_latency_max;
  int corrected_expected;
  int corrected_seen;
  int uncorrectable_expected;
  int uncorrectable_seen;
  int double_free_expected;
  int double_free_seen;
  int leak_pulses;
  int leak_last_cells;
  int two_frees_one_bank;
  int pairs_granted;
  int bank_writes[NumBanks];
  int bank_reads[NumBanks];
  int spy_offer_cycle;
  int spy_free_waits;
  int spy_reads_done;
  int spy_wait_max;
  int spy_free_wait_max;
  int spy_beside_output;
  int spy_by_guard;
  int spy_blocked_at_guard;
  int spy_data_errors;
  int spy_link_errors;

  evb_buffer u_buffer (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .wr_valid_i        (wr_valid),
      .wr_data_i         (wr_data),
      .wr_ready_o        (wr_ready),
      .wr_addr_valid_o   (wr_addr_valid),
      .wr_addr_o         (wr_addr),
      .alloc_avail_i     (avail),
      .alloc_row_i       (alloc_row),
      .alloc_bank_free_i (bank_free),
      .alloc_take_o      (take),
      .rd_valid_i        (rd_valid),
      .rd_i              (rd),
      .rd_ready_o        (rd_ready),
      .rd_link_valid_o   (link_valid),
      .rd_link_o         (link),
      .rd_return_valid_o (ret_valid),
      .rd_return_o       (ret),
      .spy_rd_valid_i    (spy_rd_valid),
      .spy_rd_i          (spy_rd),
      .spy_rd_ready_o    (spy_rd_ready),
      .spy_link_valid_o  (spy_link_valid),
      .spy_link_o        (spy_link),
      .spy_return_valid_o(spy_ret_valid),
      .spy_return_o      (spy_ret),
      .link_rd_valid_o   (link_rd_valid),
      .link_rd_cell_o    (link_rd_cell),
      .link_rd_i         (link_rd),
      .link_block_i      (link_block),
      .free_valid_o      (buf_free_valid),
      .free_o            (buf_free),
      .ecc_stat_o        (ecc_stat)
  );

  assign free_valid = {walk_free_valid, buf_free_valid};

  always_comb begin
    for (int s = 0; s < NumReadSlots; s++) begin
      free_cell[s] = buf_free[s].addr;
    end
    for (int w = 0; w < NumWalkerFrees; w++) begin
      free_cell[NumReadSlots+w] = walk_free_cell[w];
    end
  end

  evb_cell_alloc u_alloc (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .avail_o          (avail),
      .row_o            (alloc_row),
      .bank_free_o      (bank_free),
      .take_i           (take),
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

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Report an error
  function automatic void fail(string message);
    errors++;
    $display("TEST FAILED at cycle %0d: %s", cycle, message);
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // Make a random cell
  function automatic cell_data_t random_cell();
    cell_data_t value;
    for (int i = 0; i < CellWords; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Give each cell a next pointer that the link model returns
  function automatic cell_addr_t link_of(int addr);
    int unsigned mixed;
    mixed = (unsigned'(addr) * 32'h9E37_79B1) ^ 32'h5A5A_1234;
    return cell_addr_t'(mixed >> 7);
  endfunction

  function automatic int bank_of(int addr);
    return addr % NumBanks;
  endfunction

  // Take a cell from a list, optionally only of one bank or not of one bank
  function automatic int take_cell(ref int list[$], input int only_bank, input int skip_bank);
    int candidates[$];
    int pick;
    int addr;
    for (int i = 0; i < list.size(); i++) begin
      if ((only_bank < 0 || bank_of(
              list[i]
          ) == only_bank) && (skip_bank < 0 || bank_of(
              list[i]
          ) != skip_bank)) begin
        candidates.push_back(i);
        if (candidates.size() >= 16) begin
          break;
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    pick = candidates[$urandom_range(candidates.size()-1)];
    addr = list[pick];
    list.delete(pick);
    return addr;
  endfunction

  // Corrupt the output of one bank for this cycle
  task automatic force_bank(int bank, cell_code_t mask);
    case (bank)
      0: begin
        force_value[0] = u_buffer.gen_bank[0].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[0].u_ram.rdata_o = force_value[0];
      end
      1: begin
        force_value[1] = u_buffer.gen_bank[1].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[1].u_ram.rdata_o = force_value[1];
      end
      2: begin
        force_value[2] = u_buffer.gen_bank[2].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[2].u_ram.rdata_o = force_value[2];
      end
      3: begin
        force_value[3] = u_buffer.gen_bank[3].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[3].u_ram.rdata_o = force_value[3];
      end
      4: begin
        force_value[4] = u_buffer.gen_bank[4].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[4].u_ram.rdata_o = force_value[4];
      end
      5: begin
        force_value[5] = u_buffer.gen_bank[5].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[5].u_ram.rdata_o = force_value[5];
      end
      6: begin
        force_value[6] = u_buffer.gen_bank[6].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[6].u_ram.rdata_o = force_value[6];
      end
      default: begin
        force_value[7] = u_buffer.gen_bank[7].u_ram.rdata_o ^ mask;
        force u_buffer.gen_bank[7].u_ram.rdata_o = force_value[7];
      end
    endcase
    forced[bank] = 1'b1;
  endtask

  task automatic release_banks();
    if (forced[0]) release u_buffer.gen_bank[0].u_ram.rdata_o;
    if (forced[1]) release u_buffer.gen_bank[1].u_ram.rdata_o;
    if (forced[2]) release u_buffer.gen_bank[2].u_ram.rdata_o;
    if (forced[3]) release u_buffer.gen_bank[3].u_ram.rdata_o;
    if (forced[4]) release u_buffer.gen_bank[4].u_ram.rdata_o;
    if (forced[5]) release u_buffer.gen_bank[5].u_ram.rdata_o;
    if (forced[6]) release u_buffer.gen_bank[6].u_ram.rdata_o;
    if (forced[7]) release u_buffer.gen_bank[7].u_ram.rdata_o;
    for (int b = 0; b < NumBanks; b++) begin
      forced[b] = 1'b0;
    end
  endtask

  // Choose the bits to flip in a read
  function automatic cell_code_t make_mask(inject_e kind, output int word);
    cell_code_t mask;
    int first;
    int second;
    int words;
    mask = '0;
    word = $urandom_range(CodeWords - 1);
    if (kind == InjectDouble) begin
      first = $urandom_range(CodeWordW - 1);
      second = (first + 1 + $urandom_range(CodeWordW - 2)) % CodeWordW;
      mask[word*CodeWordW+first] = 1'b1;
      mask[word*CodeWordW+second] = 1'b1;
    end else begin
      words = 1 + $urandom_range(2);
      for (int k = 0; k < words; k++) begin
        int w;
        w = (word + k * 3) % CodeWords;
        mask[w*CodeWordW+$urandom_range(CodeWordW-1)] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Check what the design returned this cycle
  task automatic check_outputs();
    int now;
    int corrected_now;
    int uncorrectable_now;
    now = cycle;

    // Take the returned write addresses
    for (int p = 0; p < NumPorts; p++) begin
      if (wr_addr_valid[p]) begin
        if (pend_data[p].size() == 0) begin
          fail($sformatf("port %0d got an address without a write", p));
        end else begin
          int addr;
          int waited;
          addr   = int'(wr_addr[p]);
          waited = now - pend_cycle[p].pop_front();
          expect_true(!ref_alloc.exists(addr), $sformatf("cell %0d handed out while allocated", addr
                      ));
          ref_alloc[addr] = 1'b1;
          ref_data[addr]  = pend_data[p].pop_front();
          if (hold_written) begin
            held.push_back(addr);
          end else begin
            readable.push_back(addr);
          end
          writes_done++;
          bank_writes[bank_of(addr)]++;
          addr_wait_sum += waited;
          if (waited > addr_wait_max) begin
            addr_wait_max = waited;
          end
        end
      end
    end

    // Compare the links, which come a cycle ahead of their cells, in issue order
    for (int e = 0; e < NumDests; e++) begin
      expect_true(link_valid[e][1] -> link_valid[e][0], $sformatf(
                  "egress %0d got a link in lane 1 alone", e));
      for (int l = 0; l < NumReadSlots; l++) begin
        if (link_valid[e][l]) begin
          if (link_exp_q[e].size() == 0) begin
            fail($sformatf("egress %0d got a link it did not ask for", e));
          end else begin
            expect_t x;
            x = link_exp_q[e].pop_front();
            link_cycle_q[e].push_back(now);
            expect_true(x.chain_end || link[e][l].next == x.next, $sformatf(
                        "egress %0d cell %0d link differs", e, x.addr));
            expect_true(link[e][l].link_error == (x.link_unc && !x.chain_end), $sformatf(
                        "egress %0d cell %0d early link_error %0b", e, x.addr, link[e][l].link_error
                        ));
          end
        end
      end
    end

    // Compare the read returns in issue order
    corrected_now = 0;
    uncorrectable_now = 0;
    for (int e = 0; e < NumDests; e++) begin
      expect_true(ret_valid[e][1] -> ret_valid[e][0], $sformatf(
                  "egress %0d got a return in lane 1 alone", e));
      for (int l = 0; l < NumReadSlots; l++) begin
        if (ret_valid[e][l]) begin
          if (exp_q[e].size() == 0) begin
            fail($sformatf("egress %0d got a return it did not ask for", e));
          end else begin
            expect_t x;
            cell_data_t diff;
            x = exp_q[e].pop_front();
            diff = ret[e][l].data ^ x.data;
            if (link_cycle_q[e].size() == 0) begin
              fail($sformatf("egress %0d cell %0d returned without its link", e, x.addr));
            end else begin
              int link_cycle;
              link_cycle = link_cycle_q[e].pop_front();
              expect_true(now - link_cycle == 1, $sformatf(
                          "egress %0d cell %0d returned %0d cycles after its link",
                          e,
                          x.addr,
                          now - link_cycle
                          ));
            end
            if (x.inject == InjectDouble) begin
              diff[x.inject_word*64+:64] = '0;
              uncorrectable_now++;
            end
            if (x.inject == InjectSingle) begin
              corrected_now++;
            end
            if (x.link_unc && !x.chain_end) begin
              uncorrectable_now++;
            end
            expect_true(diff == '0, $sformatf("egress %0d cell %0d data differs", e, x.addr));
            expect_true(ret[e][l].data_error == (x.inject == InjectDouble), $sformatf(
                        "egress %0d cell %0d data_error %0b", e, x.addr, ret[e][l].data_error));
            expect_true(ret[e][l].link_error == (x.link_unc && !x.chain_end), $sformatf(
                        "egress %0d cell %0d link_error %0b", e, x.addr, ret[e][l].link_error));
            if (now - x.issue_cycle > return_latency_max) begin
              return_latency_max = now - x.issue_cycle;
            end
            reads_done++;
            bank_reads[bank_of(x.addr)]++;
            if (x.keep) begin
              kept_reads++;
              expect_true(ref_alloc.exists(x.addr), $sformatf("kept cell %0d was freed", x.addr));
              readable.push_back(x.addr);
            end
          end
        end
      end
    end

    // Compare the spy's link and return with what was written
    if (spy_link_valid) begin
      if (spy_link_exp_q.size() == 0) begin
        fail("spy got a link it did not ask for");
      end else begin
        expect_t x;
        x = spy_link_exp_q.pop_front();
        spy_link_cycle_q.push_back(now);
        expect_true(x.chain_end || spy_link.next == x.next, $sformatf(
                    "spy cell %0d link differs", x.addr));
        expect_true(spy_link.link_error == (x.link_unc && !x.chain_end), $sformatf(
                    "spy cell %0d early link_error %0b", x.addr, spy_link.link_error));
        expect_true(now - x.issue_cycle == LinkCycles, $sformatf(
                    "spy cell %0d link %0d cycles after its grant", x.addr, now - x.issue_cycle));
      end
    end
    if (spy_ret_valid) begin
      if (spy_exp_q.size() == 0) begin
        fail("spy got a return it did not ask for");
      end else begin
        expect_t x;
        cell_data_t diff;
        x = spy_exp_q.pop_front();
        diff = spy_ret.data ^ x.data;
        if (spy_link_cycle_q.size() == 0) begin
          fail($sformatf("spy cell %0d returned without its link", x.addr));
        end else begin
          expect_true(now - spy_link_cycle_q.pop_front() == 1, $sformatf(
                      "spy cell %0d returned apart from its link", x.addr));
        end
        expect_true(now - x.issue_cycle == ReturnCycles, $sformatf(
                    "spy cell %0d returned %0d cycles after its grant", x.addr, now - x.issue_cycle
                    ));
        if (x.inject == InjectDouble) begin
          diff[x.inject_word*64+:64] = '0;
          uncorrectable_now++;
          spy_data_errors++;
        end
        if (x.inject == InjectSingle) begin
          corrected_now++;
        end
        if (x.link_unc && !x.chain_end) begin
          uncorrectable_now++;
          spy_link_errors++;
        end
        expect_true(diff == '0, $sformatf("spy cell %0d data differs", x.addr));
        expect_true(spy_ret.data_error == (x.inject == InjectDouble), $sformatf(
                    "spy cell %0d data_error %0b", x.addr, spy_ret.data_error));
        expect_true(spy_ret.link_error == (x.link_unc && !x.chain_end), $sformatf(
                    "spy cell %0d link_error %0b", x.addr, spy_ret.link_error));
        expect_true(ref_alloc.exists(x.addr), $sformatf("spy cell %0d was freed", x.addr));
        spy_reads_done++;
        readable.push_back(x.addr);
      end
    end

    // Compare the ECC statistic with the injections returned this cycle
    expect_true($countones(ecc_stat.corrected) == corrected_now, $sformatf(
                "corrected statistic %0b, expected %0d", ecc_stat.corrected, corrected_now));
    expect_true(
        $countones(ecc_stat.uncorrectable) == uncorrectable_now, $sformatf(
        "uncorrectable statistic %0b, expected %0d", ecc_stat.uncorrectable, uncorrectable_now));
    corrected_expected += corrected_now;
    uncorrectable_expected += uncorrectable_now;
    corrected_seen += $countones(ecc_stat.corrected);
    uncorrectable_seen += $countones(ecc_stat.uncorrectable);

    // Match the frees of read cells
    for (int s = 0; s < NumReadSlots; s++) begin
      if (buf_free_valid[s]) begin
        int addr;
        int found;
        addr  = int'(buf_free[s].addr);
        found = -1;
        for (int i = 0; i < free_q.size(); i++) begin
          if (free_q[i].addr == addr && free_q[i].cls == buf_free[s].cls) begin
            found = i;
            break;
          end
        end
        expect_true(found >= 0, $sformatf("unexpected free of cell %0d", addr));
        expect_true(!buf_free[s].held, $sformatf("free of read cell %0d marked held", addr));
        if (found >= 0) begin
          free_q.delete(found);
          expect_true(ref_alloc.exists(addr), $sformatf("free of unallocated cell %0d", addr));
          ref_alloc.delete(addr);
        end
      end
    end
    if (buf_free_valid == '1 && buf_free[0].addr.bank == buf_free[1].addr.bank) begin
      fail("two frees of one cycle in one bank");
    end
    while (free_q.size() > 0 && free_q[0].due < now) begin
      fail($sformatf("free of cell %0d missing", free_q[0].addr));
      void'(free_q.pop_front());
    end

    // Count double frees and leaks
    double_free_seen += int'(double_free);
    if (leak) begin
      leak_pulses++;
      leak_last_cells = int'(leak_cells);
    end

    // Check the counts against the buffer size
    expect_true(int'(free_cells) + int'(allocated_cells) <= NumCells,
                "free and allocated cells exceed the buffer");
  endtask

  // Drive the inputs for the next edge
  task automatic drive_inputs();
    int now;
    now = cycle;

    // Return the links that are due
    for (int s = 0; s < NumReadSlots; s++) begin
      link_rd[s] = link_read_t'({$urandom, $urandom});
    end
    while (link_q.size() > 0 && link_q[0].due == now) begin
      link_expect_t l;
      l = link_q.pop_front();
      link_rd[l.slot] = l.value;
    end

    // Corrupt the bank outputs that are due
    release_banks();
    while (inject_q.size() > 0 && inject_q[0].due == now) begin
      inject_t j;
      j = inject_q.pop_front();
      force_bank(j.bank, j.mask);
    end

    // Offer cells on the ports
    for (int p = 0; p < NumPorts; p++) begin
      if (fired_wr[p]) begin
        wr_valid[p] = 1'b0;
        fired_wr[p] = 1'b0;
      end
      if (!wr_valid[p] && write_ports[p] && pend_data[p].size() < 2 && write_budget != 0 &&
          $urandom_range(
              99
          ) < write_pct) begin
        wr_valid[p] = 1'b1;
        wr_data[p] = random_cell();
        offer_cycle[p] = now;
        if (write_budget > 0) begin
          write_budget--;
        end
      end
    end

    // Ask for reads, two at most per egress, moving the second up when the
    // first alone was granted
    for (int e = 0; e < NumDests; e++) begin
      if (fired_rd[e] == 2) begin
        rd_valid[e] = '0;
      end else if (fired_rd[e] == 1) begin
        rd_valid[e] = {1'b0, rd_valid[e][1]};
        rd[e][0] = rd[e][1];
      end
      fired_rd[e] = 0;
      for (int l = 0; l < NumReadSlots; l++) begin
        if (!rd_valid[e][l] && (l == 0 || rd_valid[e][0]) && $urandom_range(99) < read_pct) begin
          int addr;
          addr = take_cell(readable, read_bank, -1);
          if (addr >= 0) begin
            rd_valid[e][l] = 1'b1;
            rd[e][l].addr = cell_addr_t'(addr);
            rd[e][l].chain_end = ($urandom_range(3) == 0);
            rd[e][l].keep = ($urandom_range(99) < keep_pct);
            rd[e][l].cls = class_t'($urandom);
          end
        end
      end
    end

    // Free cells as the walker would, two per cycle in different banks, and
    // mostly in banks the buffer does not free in the same cycle
    walk_free_valid = '0;
    for (int w = 0; w < NumWalkerFrees; w++) begin
      if ($urandom_range(99) < walk_pct) begin
        int addr;
        bit clash;
        addr  = take_cell(readable, -1, walk_skip_bank);
        clash = 1'b0;
        if (addr >= 0) begin
          for (int s = 0; s < NumReadSlots; s++) begin
            if (buf_free_valid[s] && bank_of(
                    int'(buf_free[s].addr)
                ) == bank_of(
                    addr
                ) && $urandom_range(
                    9
                ) != 0) begin
              clash = 1'b1;
            end
          end
          if (w > 0 && walk_free_valid[0] && bank_of(
                  int'(walk_free_cell[0])
              ) == bank_of(
                  addr
              )) begin
            clash = 1'b1;
          end
        end
        if (addr >= 0 && !clash) begin
          walk_free_valid[w] = 1'b1;
          walk_free_cell[w]  = cell_addr_t'(addr);
          ref_alloc.delete(addr);
          walks_done++;
        end else if (addr >= 0) begin
          readable.push_back(addr);
        end
      end
    end

    // Block link banks now and then
    link_block = '0;
    if ($urandom_range(99) < block_pct) begin
      link_block[$urandom_range(NumBanks-1)] = 1'b1;
    end

    // Ask for one spy read at a time, always kept, and hold it until granted
    if (fired_spy) begin
      spy_rd_valid = 1'b0;
      fired_spy = 1'b0;
    end
    if (!spy_rd_valid && $urandom_range(99) < spy_pct) begin
      int addr;
      addr = take_cell(readable, -1, -1);
      if (addr >= 0) begin
        spy_rd_valid = 1'b1;
        spy_rd.addr = cell_addr_t'(addr);
        spy_rd.chain_end = ($urandom_range(3) == 0);
        spy_rd.keep = 1'b1;
        spy_rd.cls = class_t'($urandom);
        spy_offer_cycle = now;
        spy_free_waits = 0;
      end
    end

    // Block the spy's bank on its own now and then
    if (spy_rd_valid && $urandom_range(99) < spy_block_pct) begin
      link_block[spy_rd.addr.bank] = 1'b1;
    end
  endtask

  // Record the transfers of the coming edge
  task automatic sample_handshakes();
    int now;
    int links_used;
    now = cycle;

    for (int p = 0; p < NumPorts; p++) begin
      if (wr_valid[p] && wr_ready[p]) begin
        fired_wr[p] = 1'b1;
        pend_data[p].push_back(wr_data[p]);
        pend_cycle[p].push_back(now);
        if (now - offer_cycle[p] > accept_wait_max) begin
          accept_wait_max = now - offer_cycle[p];
        end
      end
      expect_true(!wr_ready[p] || wr_valid[p], "write ready without valid");
    end

    // Match the link reads of the last cycle's grants
    links_used = 0;
    while (issue_q.size() > 0 && issue_q[0].due == now) begin
      link_issue_t issued;
      int slot;
      issued = issue_q.pop_front();
      slot   = -1;
      for (int s = 0; s < NumReadSlots; s++) begin
        if (link_rd_valid[s] && link_rd_cell[s] == issued.addr) begin
          slot = s;
        end
      end
      expect_true(slot >= 0, $sformatf("read of cell %0d without its link read", issued.addr));
      if (slot >= 0) begin
        link_expect_t l;
        l.due   = now + LinkLatency;
        l.slot  = slot;
        l.value = issued.value;
        link_q.push_back(l);
      end
      links_used++;
    end
    expect_true($countones(link_rd_valid) == links_used, "link read without a granted read");

    for (int e = 0; e < NumDests; e++) begin
      expect_true(!rd_ready[e][1] || rd_ready[e][0], "second lane granted without the first");
      if (rd_ready[e] == '1) begin
        pairs_granted++;
      end
      for (int l = 0; l < NumReadSlots; l++) begin
        if (rd_valid[e][l] && rd_ready[e][l]) begin
          int addr;
          expect_t x;
          fired_rd[e]++;
          addr = int'(rd[e][l].addr);
          expect_true(!link_block[bank_of(addr)], $sformatf(
                      "read of blocked bank %0d", bank_of(addr)));
          x.addr = addr;
          x.data = ref_data.exists(addr) ? ref_data[addr] : '0;
          x.next = link_of(addr);
          x.link_unc = ($urandom_range(99) < unc_pct);
          x.chain_end = rd[e][l].chain_end;
          x.keep = rd[e][l].keep;
          x.inject = InjectNone;
          x.inject_word = 0;
          x.issue_cycle = now;
          if ($urandom_range(99) < inject_pct) begin
            inject_t j;
            x.inject = $urandom_range(1) ? InjectDouble : InjectSingle;
            j.due = now + InjectDelay;
            j.bank = bank_of(addr);
            j.mask = make_mask(x.inject, x.inject_word);
            inject_q.push_back(j);
          end
          issue_q.push_back('{due: now + 1, addr: rd[e][l].addr,
                            value: '{next: x.next, corrected: 1'b0, uncorrectable: x.link_unc}
                            });
          exp_q[e].push_back(x);
          link_exp_q[e].push_back(x);

          // A kept cell is not freed and can be read again once it has returned
          if (!x.keep) begin
            free_q.push_back('{due: now + FreeWindow, addr: addr, cls: rd[e][l].cls});
          end
        end
        expect_true(!rd_ready[e][l] || rd_valid[e][l], "read ready without valid");
      end
    end

    // Take the spy's grant, or check how long it has waited
    expect_true(!spy_rd_ready || spy_rd_valid, "spy ready without valid");
    if (spy_rd_valid && spy_rd_ready) begin
      int addr;
      expect_t x;
      int granted_reads;
      fired_spy = 1'b1;
      addr = int'(spy_rd.addr);
      expect_true(!link_block[bank_of(addr)], $sformatf(
                  "spy read of blocked bank %0d", bank_of(addr)));
      granted_reads = $countones(rd_valid & rd_ready);
      expect_true(granted_reads < NumReadSlots, "spy granted beside two output reads");
      for (int e = 0; e < NumDests; e++) begin
        for (int l = 0; l < NumReadSlots; l++) begin
          expect_true(!(rd_valid[e][l] && rd_ready[e][l] && rd[e][l].addr.bank == spy_rd.addr.bank),
                      "spy and an output granted in one bank");
        end
      end
      if (granted_reads > 0) begin
        spy_beside_output++;
      end
      if (now - spy_offer_cycle >= SpyGuardCycles) begin
        spy_by_guard++;
      end
      if (now - spy_offer_cycle > spy_wait_max) begin
        spy_wait_max = now - spy_offer_cycle;
      end
      if (spy_free_waits > spy_free_wait_max) begin
        spy_free_wait_max = spy_free_waits;
      end
      x.addr = addr;
      x.data = ref_data.exists(addr) ? ref_data[addr] : '0;
      x.next = link_of(addr);
      x.link_unc = ($urandom_range(99) < spy_unc_pct);
      x.chain_end = spy_rd.chain_end;
      x.keep = 1'b1;
      x.inject = InjectNone;
      x.inject_word = 0;
      x.issue_cycle = now;
      if ($urandom_range(99) < spy_inject_pct) begin
        inject_t j;
        x.inject = $urandom_range(3) != 0 ? InjectDouble : InjectSingle;
        j.due = now + InjectDelay;
        j.bank = bank_of(addr);
        j.mask = make_mask(x.inject, x.inject_word);
        inject_q.push_back(j);
      end
      issue_q.push_back('{due: now + 1, addr: spy_rd.addr,
                        value: '{next: x.next, corrected: 1'b0, uncorrectable: x.link_unc}});
      spy_exp_q.push_back(x);
      spy_link_exp_q.push_back(x);
    end else if (spy_rd_valid) begin
      // A wait in a bank free of link writes counts against the guard bound
      if (!link_block[spy_rd.addr.bank]) begin
        if (spy_bound_check) begin
          expect_true(
              spy_free_waits < SpyGuardCycles, $sformatf(
              "spy waited %0d free cycles for cell %0d", spy_free_waits + 1, int'(spy_rd.addr)));
        end
        spy_free_waits++;
      end else if (now - spy_offer_cycle >= SpyGuardCycles) begin
        spy_blocked_at_guard++;
      end
    end

    // Count two frees of one bank in one cycle
    for (int b = 0; b < NumBanks; b++) begin
      int hits;
      hits = 0;
      for (int s = 0; s < NumFreeSlots; s++) begin
        if (free_valid[s] && free_cell[s].bank == bank_t'(b)) begin
          hits++;
        end
      end
      if (hits >= 2) begin
        two_frees_one_bank++;
      end
    end
  endtask

  // Track the deepest free push buffer
  int push_depth_max;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_depth
    always @(posedge clk) begin
      if (rst_ni && int'(u_alloc.gen_bank[b].u_bank.pending_o) > push_depth_max) begin
        push_depth_max = int'(u_alloc.gen_bank[b].u_bank.pending_o);
      end
    end
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      fail("watchdog: the test did not finish");
      $finish;
    end
  end

  // Run the models every cycle out of reset
  always @(negedge clk) begin
    if (rst_ni && models_on) begin
      check_outputs();
      drive_inputs();
      #1;
      // Skip the sample if a reset arrived in the meantime
      if (rst_ni && models_on) begin
        sample_handshakes();
      end
    end else if (!rst_ni) begin
      #1;
      expect_true(wr_ready == '0, "write ready in reset");
      expect_true(rd_ready == '0, "read ready in reset");
      expect_true(!spy_rd_ready, "spy ready in reset");
    end
  end

  // Forget everything the models know, as after a reset
  task automatic clear_models();
    ref_data.delete();
    ref_alloc.delete();
    readable.delete();
    held.delete();
    free_q.delete();
    link_q.delete();
    issue_q.delete();
    inject_q.delete();
    release_banks();
    for (int p = 0; p < NumPorts; p++) begin
      pend_data[p].delete();
      pend_cycle[p].delete();
      fired_wr[p] = 1'b0;
    end
    for (int e = 0; e < NumDests; e++) begin
      exp_q[e].delete();
      link_exp_q[e].delete();
      link_cycle_q[e].delete();
      fired_rd[e] = 0;
    end
    spy_exp_q.delete();
    spy_link_exp_q.delete();
    spy_link_cycle_q.delete();
    fired_spy = 1'b0;
    spy_rd_valid = 1'b0;
    wr_valid = '0;
    rd_valid = '0;
    walk_free_valid = '0;
    link_block = '0;
    leak_check = 1'b0;
  endtask

  task automatic quiet_knobs();
    write_pct = 0;
    read_pct = 0;
    walk_pct = 0;
    inject_pct = 0;
    block_pct = 0;
    unc_pct = 0;
    keep_pct = 0;
    spy_pct = 0;
    spy_block_pct = 0;
    spy_inject_pct = 0;
    spy_unc_pct = 0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Stop the traffic and wait for everything in flight
  task automatic settle();
    int pending;
    int guard;
    quiet_knobs();
    guard = 0;
    do begin
      @(posedge clk);
      pending = free_q.size() + link_q.size() + issue_q.size() + $countones(wr_valid) +
          $countones(rd_valid) + spy_exp_q.size() + int'(spy_rd_valid);
      for (int p = 0; p < NumPorts; p++) begin
        pending += pend_data[p].size();
      end
      for (int e = 0; e < NumDests; e++) begin
        pending += exp_q[e].size();
      end
      guard++;
    end while (pending != 0 && guard < 10000);
    expect_true(pending == 0, "traffic did not settle");
    wait_cycles(8);
  endtask

  // Compare the counts with the reference set
  task automatic check_counts(string where);
    int bank_sum;
    bank_sum = 0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_sum += int'(bank_free[b]);
    end
    $display("[%0d] %s: allocated %0d (reference %0d), free %0d, bank sum %0d", cycle, where,
             allocated_cells, ref_alloc.num(), free_cells, bank_sum);
    expect_true(int'(allocated_cells) == ref_alloc.num(), {where, ": allocated count"});
    expect_true(int'(free_cells) == NumCells - ref_alloc.num(), {where, ": free count"});
    expect_true(bank_sum == int'(free_cells), {where, ": bank counts"});
    expect_true(alloc_idle, {where, ": free path not idle"});
  endtask

  // Read back every readable and held cell
  task automatic drain();
    int guard;
    settle();
    while (held.size() > 0) begin
      readable.push_back(held.pop_front());
    end
    write_pct = 0;
    read_pct = 100;
    read_bank = -1;
    guard = 0;
    while (readable.size() > 0 && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    expect_true(readable.size() == 0, "drain did not finish");
    settle();
  endtask

  task automatic apply_reset(int length);
    rst_ni = 1'b0;
    models_on = 1'b0;
    clear_models();
    repeat (length) @(posedge clk);
    #1;
    rst_ni = 1'b1;
  endtask

  task automatic report_traffic(string name, int cycles);
    $display("[%0d] %s: %0d writes, %0d reads, %0d walker frees in %0d cycles", cycle, name,
             writes_done, reads_done, walks_done, cycles);
    $display("[%0d] %s: writes per cycle %0.3f, reads per cycle %0.3f", cycle, name,
             real'(writes_done) / cycles, real'(reads_done) / cycles);
    $display("[%0d] %s: accept wait max %0d, address wait max %0d mean %0.2f", cycle, name,
             accept_wait_max, addr_wait_max,
             writes_done > 0 ? real'(addr_wait_sum) / writes_done : 0.0);
  endtask

  task automatic reset_stats();
    writes_done = 0;
    reads_done = 0;
    walks_done = 0;
    accept_wait_max = 0;
    addr_wait_max = 0;
    addr_wait_sum = 0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_writes[b] = 0;
      bank_reads[b]  = 0;
    end
  endtask

  // Random traffic on every port and egress
  task automatic test_random(int cycles);
    $display("[%0d] random: %0d cycles of mixed traffic", cycle, cycles);
    write_pct = 60;
    read_pct = 70;
    read_bank = -1;
    walk_pct = 20;
    walk_skip_bank = -1;
    block_pct = 10;
    unc_pct = 5;
    spy_pct = 30;
    for (int k = 0; k < cycles / 1000; k++) begin
      // Alternate filling and emptying phases
      read_pct = (k % 2 == 0) ? 25 : 90;
      wait_cycles(1000);
      $display("[%0d] random: %0d writes, %0d reads, %0d walker frees, %0d allocated", cycle,
               writes_done, reads_done, walks_done, ref_alloc.num());
      // Slow the writes when the buffer is nearly full, so reads catch up
      write_pct = (ref_alloc.num() > NumCells * 3 / 4) ? 10 : 60;
    end
    report_traffic("random", cycles);
    expect_true(return_latency_max <= 8, $sformatf("return latency %0d", return_latency_max));
    expect_true(pairs_granted > 0, "no egress got two reads in one cycle");
    $display("[%0d] random: return latency max %0d, two frees in one bank %0d times", cycle,
             return_latency_max, two_frees_one_bank);
    $display("[%0d] random: %0d grants of two reads to one egress", cycle, pairs_granted);
    $display("[%0d] random: deepest free push buffer %0d", cycle, push_depth_max);
    report_spy("random");
    expect_true(spy_reads_done > 0, "no spy read in random traffic");
    settle();
    check_counts("random, settled");
    drain();
    check_counts("random, drained");
  endtask

  // All reads in one bank, first with room everywhere, then with room only
  // in that bank
  task automatic test_one_bank();
    int bank;
    int start;
    int target;
    bank = 3;

    // Write some cells so that the bank has cells to read
    $display("[%0d] one_bank: seeding cells", cycle);
    write_pct = 100;
    write_budget = NumCells / 4;
    wait (write_budget == 0);
    settle();
    write_budget = -1;

    // Read only that bank while writes run and the walker frees elsewhere
    $display("[%0d] one_bank: reads in bank %0d, room in every bank", cycle, bank);
    reset_stats();
    start = cycle;
    write_pct = 100;
    read_pct = 100;
    read_bank = bank;
    walk_pct = 60;
    walk_skip_bank = bank;
    wait_cycles(1500);
    report_traffic("one_bank room everywhere", cycle - start);
    $display("[%0d] one_bank: bank %0d did %0d reads and %0d writes in %0d cycles", cycle, bank,
             bank_reads[bank], bank_writes[bank], cycle - start);

    // The bank has one port, so its reads and writes share it; the writes
    // must keep their full rate in the other banks
    expect_true(real'(writes_done) / (cycle - start) > 1.8, "writes slowed by reads of one bank");
    expect_true(real'(bank_reads[bank] + bank_writes[bank]) / (cycle - start) > 0.9,
                "bank port idle while reads wait");
    settle();
    drain();

    // Fill the buffer, then free a few cells of the bank
    $display("[%0d] one_bank: filling the buffer", cycle);
    hold_written = 1'b1;
    write_pct = 100;
    write_budget = NumCells - ref_alloc.num();
    target = 0;
    while (write_budget != 0 && target < 4 * NumCells) begin
      @(posedge clk);
      target++;
    end
    settle();
    hold_written = 1'b0;
    write_budget = -1;
    expect_true(free_cells == 0, "buffer did not fill");
    check_counts("one_bank, full");

    // Free 64 cells of the bank, which go to its free-list RAM, and write
    // them again; the prefetch must give one row per cycle from the RAM
    for (int i = 0; i < 64; i++) begin
      int addr;
      addr = take_cell(held, bank, -1);
      @(negedge clk);
      #2;
      walk_free_valid = '0;
      if (addr >= 0) begin
        walk_free_valid[0] = 1'b1;
        walk_free_cell[0]  = cell_addr_t'(addr);
        ref_alloc.delete(addr);
      end
      @(posedge clk);
      #1;
      walk_free_valid = '0;
    end
    wait_cycles(8);
    begin
      int first_write;
      int written_before;
      written_before = writes_done;
      hold_written = 1'b1;
      write_pct = 100;
      write_budget = 64;
      first_write = -1;
      while (writes_done - written_before < 64) begin
        @(posedge clk);
        if (first_write < 0 && writes_done > written_before) begin
          first_write = cycle;
        end
      end
      $display("[%0d] one_bank: 64 rows of bank %0d from its free list in %0d cycles", cycle, bank,
               cycle - first_write);
      expect_true(cycle - first_write <= 72, "a bank gives less than one row per cycle");
      settle();
      hold_written = 1'b0;
      write_budget = -1;
    end
    check_counts("one_bank, full again");

    for (int i = 0; i < 16; i++) begin
      int addr;
      addr = take_cell(held, bank, -1);
      @(negedge clk);
      #2;
      walk_free_valid = '0;
      if (addr >= 0) begin
        walk_free_valid[0] = 1'b1;
        walk_free_cell[0]  = cell_addr_t'(addr);
        ref_alloc.delete(addr);
      end
      @(posedge clk);
      #1;
      walk_free_valid = '0;
    end
    wait_cycles(8);
    expect_true(avail == bank_mask_t'(1 << bank), $sformatf("only bank %0d should have room", bank
                ));

    // Read the bank while every port writes
    begin
      int from_bank;
      from_bank = 0;
      for (int i = held.size() - 1; i >= 0; i--) begin
        if (bank_of(held[i]) == bank) begin
          readable.push_back(held[i]);
          held.delete(i);
          from_bank++;
        end
      end
      $display("[%0d] one_bank: %0d cells of bank %0d to read, room only there", cycle, from_bank,
               bank);
    end
    // Offer about 0.4 writes per cycle in all, less than the reads free,
    // so every wait is a wait for the bank and not for space
    reset_stats();
    start = cycle;
    write_pct = (40 / NumPorts > 0) ? 40 / NumPorts : 1;
    read_pct = 100;
    read_bank = bank;
    walk_pct = 0;
    wait_cycles(1000);
    report_traffic("one_bank light writes", cycle - start);
    $display("[%0d] one_bank: write wait bound %0d cycles", cycle, GuardWaitBound);
    expect_true(writes_done > (cycle - start) / 8, "writes starved by reads of one bank");
    expect_true(reads_done > (cycle - start) / 4, "reads starved by writes");
    expect_true(addr_wait_max <= GuardWaitBound, $sformatf("write waited %0d cycles", addr_wait_max
                ));

    // Offer writes on every port in every cycle; the staging stays above its
    // high-water mark, and reads go when the bank has no room
    reset_stats();
    start = cycle;
    write_pct = 100;
    wait_cycles(1000);
    report_traffic("one_bank heavy writes", cycle - start);
    expect_true(writes_done > (cycle - start) / 8, "writes starved under heavy load");
    expect_true(reads_done > (cycle - start) / 8, "reads starved under heavy load");

    // Let the reads make room for the staged writes before stopping
    write_pct = 0;
    wait_cycles(200);
    settle();
    drain();
    check_counts("one_bank, drained");
  endtask

  // Single and double bit errors in the data banks
  task automatic test_ecc(int cycles);
    $display("[%0d] ecc: %0d cycles with errors forced into the bank outputs", cycle, cycles);
    write_pct = 50;
    read_pct = 60;
    read_bank = -1;
    walk_pct = 0;
    inject_pct = 30;
    unc_pct = 20;
    for (int k = 0; k < cycles / 1000; k++) begin
      wait_cycles(1000);
      $display("[%0d] ecc: %0d reads, corrected %0d of %0d, uncorrectable %0d of %0d", cycle,
               reads_done, corrected_seen, corrected_expected, uncorrectable_seen,
               uncorrectable_expected);
      write_pct = (ref_alloc.num() > NumCells * 3 / 4) ? 10 : 50;
    end
    drain();
    $display("[%0d] ecc: corrected %0d of %0d, uncorrectable %0d of %0d", cycle, corrected_seen,
             corrected_expected, uncorrectable_seen, uncorrectable_expected);
    expect_true(corrected_expected > 20, "too few single-bit errors injected");
    expect_true(uncorrectable_expected > 20, "too few double-bit errors injected");
    expect_true(corrected_seen == corrected_expected, "corrected count");
    expect_true(uncorrectable_seen == uncorrectable_expected, "uncorrectable count");
    check_counts("ecc, drained");
  endtask

  // Free one cell from the walker slots at the next edge
  task automatic walker_free(int slot, int addr);
    @(negedge clk);
    #2;
    walk_free_valid[slot] = 1'b1;
    walk_free_cell[slot]  = cell_addr_t'(addr);
    @(posedge clk);
    #1;
    walk_free_valid = '0;
  endtask

  task automatic test_double_free();
    int a;
    int b;
    int c;
    int never;

    $display("[%0d] double_free: writing cells to hold", cycle);
    hold_written = 1'b1;
    write_pct = 100;
    write_budget = 64;
    wait (write_budget == 0);
    settle();
    hold_written = 1'b0;
    write_budget = -1;
    check_counts("double_free, written");

    // Free a cell, then free it again
    a = held.pop_front();
    $display("[%0d] double_free: freeing cell %0d twice", cycle, a);
    ref_alloc.delete(a);
    walker_free(0, a);
    wait_cycles(10);
    walker_free(1, a);
    double_free_expected++;
    wait_cycles(10);

    // Free a row that was never handed out
    never = (CellsPerBank - 1) * NumBanks + 5;
    expect_true(!ref_alloc.exists(never), "chosen row is allocated");
    $display("[%0d] double_free: freeing never-used cell %0d", cycle, never);
    walker_free(0, never);
    double_free_expected++;
    wait_cycles(10);

    // Free one cell on both walker slots in one cycle
    b = held.pop_front();
    $display("[%0d] double_free: freeing cell %0d twice in one cycle", cycle, b);
    ref_alloc.delete(b);
    @(negedge clk);
    #2;
    walk_free_valid   = '1;
    walk_free_cell[0] = cell_addr_t'(b);
    walk_free_cell[1] = cell_addr_t'(b);
    @(posedge clk);
    #1;
    walk_free_valid = '0;
    double_free_expected++;

    // Free a cell on a walker slot while a second cell of its bank is read
    c = held.pop_front();
    ref_alloc.delete(c);
    walker_free(0, c);
    wait_cycles(10);
    walker_free(0, c);
    double_free_expected++;
    wait_cycles(10);

    settle();
    $display("[%0d] double_free: %0d double frees counted, %0d expected", cycle, double_free_seen,
             double_free_expected);
    expect_true(double_free_seen == double_free_expected, "double free count");
    check_counts("double_free, after frees");

    // Cycle the free lists to show no cell comes out twice
    $display("[%0d] double_free: cycling the free lists", cycle);
    reset_stats();
    write_pct = 60;
    read_pct  = 80;
    read_bank = -1;
    for (int k = 0; k < 6; k++) begin
      wait_cycles(1000);
      write_pct = (ref_alloc.num() > NumCells * 3 / 4) ? 10 : 60;
      $display("[%0d] double_free: %0d writes, %0d reads", cycle, writes_done, reads_done);
    end
    settle();
    drain();
    check_counts("double_free, drained");
    expect_true(double_free_seen == double_free_expected, "double frees in normal traffic");
  endtask

  // Allocation in the first cycle after reset, and reset in mid-traffic
  task automatic test_reset();
    int first_accept;
    int first_addr;
    int release_cycle;
    bit taken[NumPorts];

    for (int round = 0; round < 3; round++) begin
      // Run traffic, then reset at an odd moment
      $display("[%0d] reset: round %0d, traffic before reset", cycle, round);
      write_pct = 70;
      read_pct  = 70;
      read_bank = -1;
      walk_pct  = 20;
      block_pct = 10;
      wait_cycles(500 + $urandom_range(300));
      #($urandom_range(8) + 1);
      $display("[%0d] reset: asserted in mid-traffic", cycle);
      rst_ni = 1'b0;
      models_on = 1'b0;
      clear_models();

      // Offer writes and reads during reset, which must not be taken
      wr_valid = '1;
      for (int p = 0; p < NumPorts; p++) begin
        wr_data[p] = random_cell();
      end
      repeat (4) @(posedge clk);
      #1;
      expect_true(free_cells == cell_count_t'(NumCells), "free count in reset");
      expect_true(allocated_cells == '0, "allocated count in reset");
      expect_true(avail == '1, "prefetch not ready in reset");

      // Release and offer a write on every port at once
      rst_ni = 1'b1;
      release_cycle = cycle;
      first_accept = -1;
      first_addr = -1;
      for (int p = 0; p < NumPorts; p++) begin
        pend_data[p].delete();
        pend_cycle[p].delete();
      end
      for (int k = 0; k < 8; k++) begin
        @(negedge clk);
        if (wr_addr_valid != '0 && first_addr < 0) begin
          first_addr = cycle - release_cycle;
        end
        check_outputs();
        #1;
        for (int p = 0; p < NumPorts; p++) begin
          taken[p] = wr_valid[p] && wr_ready[p];
          if (taken[p]) begin
            if (first_accept < 0) begin
              first_accept = cycle - release_cycle;
            end
            pend_data[p].push_back(wr_data[p]);
            pend_cycle[p].push_back(cycle);
          end
        end
        @(posedge clk);
        #1;
        for (int p = 0; p < NumPorts; p++) begin
          if (taken[p]) begin
            wr_valid[p] = 1'b0;
          end
        end
      end
      $display("[%0d] reset: first write taken in cycle %0d after release, first address %0d",
               cycle, first_accept, first_addr);
      // The ready flag leaves reset with the rest of the logic, so the first
      // write is taken at the second edge after release
      expect_true(first_accept >= 0 && first_accept <= 1, "first write late after reset");
      expect_true(first_addr >= 0 && first_addr <= first_accept + 2,
                  "first address late after reset");

      // Hand the written cells to the models
      models_on = 1'b1;
      wait_cycles(4);
      settle();
      for (int p = 0; p < NumPorts; p++) begin
        expect_true(pend_data[p].size() == 0, "write after reset without an address");
      end
      check_counts("reset, after first writes");

      // Allocate a quarter of the buffer with no frees, which only the
      // never-used rows can supply
      begin
        int start;
        int written_before;
        written_before = writes_done;
        start = cycle;
        hold_written = 1'b1;
        write_pct = 100;
        write_budget = NumCells / 4;
        wait (write_budget == 0);
        settle();
        hold_written = 1'b0;
        write_budget = -1;
        $display("[%0d] reset: %0d cells allocated from reset in %0d cycles, %0.2f per cycle",
                 cycle, writes_done - written_before, cycle - start,
                 real'(writes_done - written_before) / (cycle - start));
        expect_true(writes_done - written_before == NumCells / 4, "burst after reset incomplete");
        expect_true(real'(writes_done - written_before) / (cycle - start) > 1.5,
                    "allocation after reset slower than 1.5 cells per cycle");
        check_counts("reset, after burst");
        drain();
      end
    end
    reset_stats();
    test_random(3000);
  endtask

  // Leak check with cells left allocated, then normal traffic
  task automatic test_leak();
    int kept;
    $display("[%0d] leak: leak check with nothing allocated", cycle);
    leak_pulses = 0;
    @(negedge clk);
    leak_check = 1'b1;
    @(negedge clk);
    leak_check = 1'b0;
    wait_cycles(4);
    expect_true(leak_pulses == 0, "leak reported with nothing allocated");

    $display("[%0d] leak: traffic leaving cells allocated", cycle);
    write_pct = 60;
    read_pct  = 50;
    read_bank = -1;
    walk_pct  = 10;
    wait_cycles(1500);
    settle();
    kept = ref_alloc.num();
    expect_true(kept > 0, "no cells left allocated");
    check_counts("leak, before check");

    @(negedge clk);
    leak_check = 1'b1;
    @(negedge clk);
    leak_check = 1'b0;
    wait_cycles(4);
    $display("[%0d] leak: %0d pulses, %0d cells reported, %0d left allocated", cycle, leak_pulses,
             leak_last_cells, kept);
    expect_true(leak_pulses == 1, "leak not reported once");
    expect_true(leak_last_cells == kept, "leaked cell count");

    // Every cell is free again
    ref_alloc.delete();
    ref_data.delete();
    readable.delete();
    held.delete();
    check_counts("leak, after reinit");
    for (int b = 0; b < NumBanks; b++) begin
      expect_true(int'(bank_free[b]) == CellsPerBank, $sformatf("bank %0d count after reinit", b));
    end

    // Allocate every cell again without handing one out twice
    $display("[%0d] leak: filling the buffer after reinit", cycle);
    hold_written = 1'b1;
    write_pct = 100;
    write_budget = NumCells;
    while (write_budget != 0) begin
      @(posedge clk);
    end
    settle();
    hold_written = 1'b0;
    write_budget = -1;
    expect_true(free_cells == 0, "buffer did not refill");
    check_counts("leak, refilled");
    drain();
    check_counts("leak, drained");
    leak_pulses = 0;
    @(negedge clk);
    leak_check = 1'b1;
    @(negedge clk);
    leak_check = 1'b0;
    wait_cycles(4);
    expect_true(leak_pulses == 0, "leak reported after drain");
  endtask

  // Cells of one port staged back to back, then written as room appears
  task automatic test_one_port();
    int start;
    $display("[%0d] one_port: filling the buffer", cycle);
    hold_written = 1'b1;
    write_pct = 100;
    write_budget = NumCells;
    wait (write_budget == 0);
    wait_cycles(20);
    hold_written = 1'b0;
    write_budget = -1;

    // Stage cells of port 0 while there is no room
    write_ports  = port_mask_t'(1);
    wait_cycles(20);
    $display("[%0d] one_port: %0d cells of port 0 waiting", cycle, pend_data[0].size());
    expect_true(pend_data[0].size() == 2, "port 0 has not two cells staged");
    write_pct = 0;

    // Make room in every bank at once
    for (int i = 0; i < NumBanks; i += 2) begin
      int first;
      int second;
      first  = take_cell(held, i, -1);
      second = take_cell(held, i + 1, -1);
      @(negedge clk);
      #2;
      walk_free_valid   = '1;
      walk_free_cell[0] = cell_addr_t'(first);
      walk_free_cell[1] = cell_addr_t'(second);
      ref_alloc.delete(first);
      ref_alloc.delete(second);
      @(posedge clk);
      #1;
      walk_free_valid = '0;
    end
    settle();
    check_counts("one_port, after room");

    // Stream from port 0 alone while the buffer drains
    while (held.size() > 0) begin
      readable.push_back(held.pop_front());
    end
    reset_stats();
    start = cycle;
    write_pct = 100;
    read_pct = 100;
    wait_cycles(1000);
    report_traffic("one_port stream", cycle - start);
    expect_true(real'(writes_done) / (cycle - start) > 0.45,
                "one port writes below 0.45 per cycle");
    write_ports = '1;
    drain();
    check_counts("one_port, drained");
  endtask

  // Kept reads beside freeing reads, with errors, then every cell freed by a last read
  task automatic test_keep(int cycles);
    int kept_before;
    $display("[%0d] keep: %0d cycles with two reads in five kept", cycle, cycles);
    kept_before = kept_reads;
    for (int k = 0; k < cycles / 1000; k++) begin
      write_pct = (ref_alloc.num() > NumCells * 3 / 4) ? 10 : 50;
      read_pct = 70;
      read_bank = -1;
      walk_pct = 10;
      walk_skip_bank = -1;
      block_pct = 5;
      inject_pct = 10;
      unc_pct = 10;
      keep_pct = 40;
      spy_pct = 50;
      spy_inject_pct = 10;
      spy_unc_pct = 10;
      wait_cycles(1000);
      $display("[%0d] keep: %0d reads, %0d kept, %0d allocated", cycle, reads_done, kept_reads,
               ref_alloc.num());
    end

    // Every cell read with the keep bit must still be allocated
    settle();
    check_counts("keep, settled");
    expect_true(kept_reads - kept_before > cycles / 10, "too few kept reads");
    expect_true(corrected_seen == corrected_expected, "corrected count");
    expect_true(uncorrectable_seen == uncorrectable_expected, "uncorrectable count");
    drain();
    check_counts("keep, drained");
  endtask

  // Report the spy's reads so far
  task automatic report_spy(string name);
    $display("[%0d] spy %s: %0d reads, %0d beside an output read, %0d after the guard", cycle,
             name, spy_reads_done, spy_beside_output, spy_by_guard);
    $display("[%0d] spy %s: wait max %0d, free-bank wait max %0d, %0d guarded waits blocked",
             cycle, name, spy_wait_max, spy_free_wait_max, spy_blocked_at_guard);
  endtask

  // Spy reads against busy outputs, with blocked banks and with errors
  task automatic test_spy();
    int busy_cycles;
    int start;
    int reads_before;
    int guard_before;
    int beside_before;
    int blocked_before;

    $display("[%0d] spy: seeding cells", cycle);
    write_pct = 100;
    write_budget = NumCells / 4;
    wait (write_budget == 0);
    settle();
    write_budget = -1;
    check_counts("spy, seeded");

    // Every output asks for two reads in every cycle. The reads are kept, so
    // the cells stay readable, and no write runs, so only link writes block.
    $display("[%0d] spy: four busy outputs, no writes", cycle);
    read_pct = 100;
    read_bank = -1;
    keep_pct = 100;
    spy_pct = 100;
    spy_bound_check = 1'b1;
    busy_cycles = 0;
    start = cycle;
    repeat (3000) begin
      @(posedge clk);
      #2;
      if (rd_valid == '1) begin
        busy_cycles++;
      end
    end
    report_spy("busy");
    $display("[%0d] spy: every output requesting in %0d of %0d cycles", cycle, busy_cycles,
             cycle - start);
    expect_true(busy_cycles > (cycle - start) * 9 / 10, "outputs not busy enough");
    expect_true(spy_reads_done > 300, "too few spy reads against busy outputs");
    expect_true(spy_by_guard > 0, "no spy read granted by the guard");
    expect_true(spy_free_wait_max <= SpyGuardCycles, "spy waited past the guard");

    // Block the spy's own bank often, so the guard has to wait for it
    $display("[%0d] spy: busy outputs, spy bank blocked half the time", cycle);
    reads_before = spy_reads_done;
    blocked_before = spy_blocked_at_guard;
    guard_before = spy_by_guard;
    spy_block_pct = 50;
    block_pct = 10;
    wait_cycles(3000);
    report_spy("blocked");
    expect_true(spy_reads_done - reads_before > 100, "too few spy reads with a blocked bank");
    expect_true(spy_blocked_at_guard > blocked_before, "guard never held by a blocked bank");
    expect_true(spy_by_guard > guard_before, "no guarded grant with a blocked bank");
    spy_block_pct = 0;
    block_pct = 0;

    // Light output traffic leaves slots free for the spy
    $display("[%0d] spy: light outputs", cycle);
    settle();
    reads_before = spy_reads_done;
    guard_before = spy_by_guard;
    beside_before = spy_beside_output;
    read_pct = 30;
    keep_pct = 100;
    spy_pct = 100;
    wait_cycles(2000);
    report_spy("light");
    expect_true(spy_reads_done - reads_before - (spy_by_guard - guard_before) > 100,
                "too few spy reads in free slots");
    expect_true(spy_beside_output > beside_before, "no spy read beside an output read");
    settle();
    check_counts("spy, after kept traffic");

    // Errors in the spy's cells and links, with writes and frees around them
    $display("[%0d] spy: errors in the spy's data and links, mixed traffic", cycle);
    spy_bound_check = 1'b0;
    reads_before = spy_reads_done;
    for (int k = 0; k < 4; k++) begin
      write_pct = (ref_alloc.num() > NumCells * 3 / 4) ? 10 : 40;
      read_pct = 80;
      keep_pct = 30;
      walk_pct = 5;
      block_pct = 5;
      inject_pct = 10;
      unc_pct = 5;
      spy_pct = 100;
      spy_inject_pct = 40;
      spy_unc_pct = 30;
      wait_cycles(1000);
      $display("[%0d] spy: %0d spy reads, %0d data and %0d link errors, uncorrectable %0d of %0d",
               cycle, spy_reads_done, spy_data_errors, spy_link_errors, uncorrectable_seen,
               uncorrectable_expected);
    end
    settle();
    report_spy("errors");
    expect_true(spy_reads_done - reads_before > 200, "too few spy reads in mixed traffic");
    expect_true(spy_data_errors > 10, "too few uncorrectable spy data words");
    expect_true(spy_link_errors > 10, "too few uncorrectable spy links");
    expect_true(corrected_seen == corrected_expected, "corrected count");
    expect_true(uncorrectable_seen == uncorrectable_expected, "uncorrectable count");
    check_counts("spy, settled");
    drain();
    check_counts("spy, drained");
  endtask

  // Count invariant under heavy frees, checked at many settled points
  task automatic test_invariant();
    for (int k = 0; k < 10; k++) begin
      write_pct = 80;
      read_pct = 60;
      read_bank = -1;
      walk_pct = 60;
      walk_skip_bank = -1;
      block_pct = 5;
      wait_cycles(300 + $urandom_range(300));
      $display("[%0d] invariant: round %0d", cycle, k);
      settle();
      check_counts($sformatf("invariant round %0d", k));
    end
    $display("[%0d] invariant: two frees in one bank %0d times, deepest push buffer %0d", cycle,
             two_frees_one_bank, push_depth_max);
    expect_true(two_frees_one_bank > 0, "no cycle with two frees in one bank");
    drain();
    check_counts("invariant, drained");
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    $display("tb_evb_buffer: test %s, %0d ports, %0d cells", test_name, NumPorts, NumCells);

    errors = 0;
    checks = 0;
    cycle = 0;
    models_on = 1'b0;
    hold_written = 1'b0;
    write_ports = '1;
    write_budget = -1;
    read_bank = -1;
    walk_skip_bank = -1;
    double_free_expected = 0;
    double_free_seen = 0;
    corrected_expected = 0;
    corrected_seen = 0;
    uncorrectable_expected = 0;
    uncorrectable_seen = 0;
    leak_pulses = 0;
    two_frees_one_bank = 0;
    kept_reads = 0;
    spy_bound_check = 1'b0;
    spy_reads_done = 0;
    spy_wait_max = 0;
    spy_free_wait_max = 0;
    spy_beside_output = 0;
    spy_by_guard = 0;
    spy_blocked_at_guard = 0;
    spy_data_errors = 0;
    spy_link_errors = 0;
    spy_offer_cycle = 0;
    spy_free_waits = 0;
    return_latency_max = 0;
    pairs_granted = 0;
    push_depth_max = 0;
    quiet_knobs();
    reset_stats();
    wr_data = '0;
    rd = '0;
    spy_rd = '0;
    walk_free_cell = '0;
    link_rd = '0;
    for (int b = 0; b < NumBanks; b++) begin
      forced[b] = 1'b0;
    end

    // Reset with a falling edge so every flop sees it
    rst_ni = 1'b1;
    #1;
    apply_reset(5);
    models_on = 1'b1;

    case (test_name)
      "random": test_random(NumCells > 4096 ? 20000 : 10000);
      "one_bank": test_one_bank();
      "ecc": test_ecc(6000);
      "double_free": test_double_free();
      "reset": test_reset();
      "leak": test_leak();
      "invariant": test_invariant();
      "one_port": test_one_port();
      "keep": test_keep(8000);
      "spy": test_spy();
      default: fail({"unknown test ", test_name});
    endcase

    wait_cycles(4);
    $display("tb_evb_buffer: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
