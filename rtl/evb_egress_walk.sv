// Egress descriptor fetch and chain walk

`include "evb_assert.svh"

module evb_egress_walk
  import evb_pkg::*;
#(
    parameter int unsigned ReturnDepth = 8,
    parameter int unsigned RequestDepth = 4,
    parameter int unsigned TagDepth = 8,
    parameter int unsigned DescDepth = 4,
    parameter int unsigned FragDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Event start
    input logic       start_i,
    input handle_t    start_handle_i,
    input class_t     start_cls_i,
    input port_mask_t start_received_i,
    input logic       start_keep_i,
    input logic       start_copy_i,

    // Descriptor reads
    output logic    desc_rd_valid_o,
    output port_t   desc_rd_port_o,
    output handle_t desc_rd_handle_o,
    input  logic    desc_rd_ready_i,
    input  logic    desc_return_valid_i,
    input  desc_t   desc_return_i,

    // Cell reads, the oldest in lane 0
    output logic         [NumReadSlots-1:0] rd_valid_o,
    output cell_read_t   [NumReadSlots-1:0] rd_o,
    input  logic         [NumReadSlots-1:0] rd_ready_i,
    input  logic         [NumReadSlots-1:0] rd_link_valid_i,
    input  cell_link_t   [NumReadSlots-1:0] rd_link_i,
    input  logic         [NumReadSlots-1:0] rd_return_valid_i,
    input  cell_return_t [NumReadSlots-1:0] rd_return_i,

    // Fragments in output order
    output logic  frag_valid_o,
    output port_t frag_port_o,
    output desc_t frag_desc_o,
    input  logic  frag_ready_i,

    // Cells in output order; a zero cell stands for one that could not be reached
    output logic       cell_valid_o,
    output logic       cell_zero_o,
    output cell_data_t cell_data_o,
    input  logic       cell_ready_i,

    // Error found in the cell now offered
    output logic cell_error_o,

    // Class credit of a kept fragment
    output logic          credit_valid_o,
    output class_credit_t credit_o,

    // Status
    output logic ready_o,
    output logic idle_o
);

  localparam int unsigned ChainW = $clog2(NumChains);
  localparam int unsigned CreditW = $clog2(ReturnDepth + 1);
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);
  localparam int unsigned FragEntryW = PortW + $bits(desc_t);
  localparam int unsigned ReturnW = CellDataW + 1;
  localparam int unsigned RequestW = $bits(cell_read_t) + ChainW;
  localparam int unsigned InflightW = ChainW + 1;
  localparam int unsigned ChainCountW = FragCellsW + 1;

  typedef logic [ChainW-1:0] chain_t;

  typedef struct packed {
    port_t                port;
    class_t               cls;
    logic                 keep;
    logic                 credit;
    logic                 empty_credit;
    logic                 active;
    logic [NumChains-1:0] chain_ready;
    desc_t                desc;
  } desc_entry_t;

  localparam int unsigned DescEntryW = $bits(desc_entry_t);

  typedef struct packed {
    logic       error;
    cell_data_t data;
  } return_entry_t;

  typedef struct packed {
    cell_read_t read;
    chain_t     chain;
  } request_t;

  typedef struct packed {
    chain_t chain;
    logic   chain_end;
  } inflight_t;

  // Event state
  handle_t handle_q;
  class_t cls_q;
  logic keep_q;
  logic credit_q;
  port_mask_t fetch_mask_q;
  port_mask_t return_mask_q;
  port_t fetch_port;
  port_t return_port;

  // Descriptor read-ahead
  logic [DescCountW-1:0] desc_pending_q;
  logic [DescCountW-1:0] desc_count;
  logic desc_fire;
  desc_entry_t desc_in;
  logic desc_push_ready;
  logic desc_valid;
  desc_entry_t desc_head;
  logic desc_pop;
  logic desc_empty;

  // Fragment walk
  logic frag_active_q;
  class_t frag_cls_q;
  logic frag_keep_q;
  logic frag_credit_q;
  logic dead_q;
  frag_cells_t cell_index_q;
  frag_cells_t cell_total_q;
  cell_addr_t [NumChains-1:0] chain_addr_q;
  logic [NumChains-1:0] chain_ready_q;
  logic [NumChains-1:0] chain_broken_q;
  chain_t issue_chain;
  logic link_back;
  cell_addr_t issue_addr;
  logic issue_ready;
  logic issue_broken;
  logic issue_zero;
  logic issue_read;
  logic issue_step;
  logic issue_chain_end;
  logic [NumReadSlots-1:0] return_link;
  logic [NumReadSlots-1:0] link_back_lane;
  cell_link_t link_back_return;
  logic last_cell;
  logic last_read;
  logic load_frag;
  logic load_empty_credit;
  logic reads_drained;

  // Class credits of kept fragments
  logic frag_credit;
  logic empty_credit;
  logic credit_out_valid_q;
  class_credit_t credit_out_q;

  // Credits and queues
  logic [CreditW-1:0] credits_q;
  logic credit_ok;
  logic credit_take;
  logic credit_give;
  logic frag_push_ready;
  logic frag_empty;
  logic tag_push_ready;
  logic tag_valid;
  logic tag_zero;
  logic tag_empty;
  logic [NumReadSlots-1:0] request_push_ready;
  logic request_empty;
  request_t request_in;
  request_t [NumReadSlots-1:0] request_head;
  logic [NumReadSlots-1:0] granted;
  inflight_t [NumReadSlots-1:0] inflight_in;
  logic [NumReadSlots-1:0] inflight_push_ready;
  logic [NumReadSlots-1:0] inflight_valid;
  logic inflight_empty;
  inflight_t [NumReadSlots-1:0] inflight_head;
  logic [NumReadSlots-1:0] data_push_ready;
  return_entry_t [NumReadSlots-1:0] data_in;
  return_entry_t [NumReadSlots-1:0] data_head;
  logic [NumReadSlots-1:0] data_valid;
  logic data_empty;
  logic cell_pop;

  // Fill levels the credits already cover
  logic [$clog2(FragDepth + 1)-1:0] frag_count_unused;
  logic [$clog2(TagDepth + 1)-1:0] tag_count_unused;
  logic [$clog2(RequestDepth + 1)-1:0] request_count_unused;
  logic [$clog2(ReturnDepth + 1)-1:0] inflight_count_unused;
  logic [$clog2(ReturnDepth + 1)-1:0] data_count_unused;
  logic desc_full_unused;
  logic frag_full_unused;
  logic tag_full_unused;
  logic unused;

  // Pick the lowest port still to fetch and still to return
  always_comb begin
    fetch_port  = '0;
    return_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (fetch_mask_q[p]) begin
        fetch_port = port_t'(p);
      end
      if (return_mask_q[p]) begin
        return_port = port_t'(p);
      end
    end
  end

  // Request descriptors while the read-ahead has room
  assign desc_rd_valid_o = (fetch_mask_q != '0) &&
      ((desc_pending_q + desc_count) < DescCountW'(DescDepth));
  assign desc_rd_port_o = fetch_port;
  assign desc_rd_handle_o = handle_q;
  assign desc_fire = desc_rd_valid_o && desc_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handle_q       <= '0;
      cls_q          <= '0;
      keep_q         <= 1'b0;
      credit_q       <= 1'b0;
      fetch_mask_q   <= '0;
      return_mask_q  <= '0;
      desc_pending_q <= '0;
    end else begin
      if (start_i) begin
        handle_q      <= start_handle_i;
        cls_q         <= start_cls_i;
        keep_q        <= start_keep_i;
        credit_q      <= start_keep_i && !start_copy_i;
        fetch_mask_q  <= start_received_i;
        return_mask_q <= start_received_i;
      end else begin
        if (desc_fire) begin
          fetch_mask_q[fetch_port] <= 1'b0;
        end
        if (desc_return_valid_i) begin
          return_mask_q[return_port] <= 1'b0;
        end
      end
      desc_pending_q <= desc_pending_q + DescCountW'(desc_fire) - DescCountW'(desc_return_valid_i);
    end
  end

  // Hold returned descriptors in port order
  // The flags that a fragment load needs from its cell count are decoded here,
  // so the load reads them from the queue head without a compare.
  always_comb begin
    desc_in = '{
        port: return_port,
        cls: cls_q,
        keep: keep_q,
        credit: credit_q,
        empty_credit: credit_q && (desc_return_i.cells == '0),
        active: desc_return_i.cells != '0,
        chain_ready: '0,
        desc: desc_return_i
    };
    for (int unsigned c = 0; c < NumChains; c++) begin
      desc_in.chain_ready[c] = desc_return_i.cells > frag_cells_t'(c);
    end
  end

  evb_fifo #(
      .Width(DescEntryW),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_return_valid_i),
      .push_ready_o(desc_push_ready),
      .push_data_i (desc_in),
      .pop_valid_o (desc_valid),
      .pop_ready_i (desc_pop),
      .pop_data_o  (desc_head),
      .count_o     (desc_count),
      .full_o      (desc_full_unused),
      .empty_o     (desc_empty)
  );

  // Walk the four chains of the current fragment in cell order. A link that returns for the chain
  // whose turn it is issues at once, which keeps four chains ahead of the output at the buffer's
  // return latency. The links come a cycle ahead of the data, and two links in one cycle belong to
  // two chains.
  assign issue_chain = chain_t'(cell_index_q);

  always_comb begin
    for (int unsigned l = 0; l < NumReadSlots; l++) begin
      return_link[l] = rd_link_valid_i[l] && !inflight_head[l].chain_end;
      link_back_lane[l] = return_link[l] && (inflight_head[l].chain == issue_chain);
    end
  end

  assign link_back = link_back_lane != '0;
  assign link_back_return = link_back_lane[1] ? rd_link_i[1] : rd_link_i[0];
  assign issue_addr = link_back ? link_back_return.next : chain_addr_q[issue_chain];
  assign issue_ready = link_back ? !link_back_return.link_error : chain_ready_q[issue_chain];
  assign issue_broken = link_back ? link_back_return.link_error : chain_broken_q[issue_chain];
  assign issue_zero = frag_active_q && (dead_q || issue_broken) && tag_push_ready;
  assign credit_ok = credits_q < CreditW'(ReturnDepth);
  assign issue_read = frag_active_q && !dead_q && !issue_broken && issue_ready && credit_ok &&
      tag_push_ready && request_push_ready[0];
  assign issue_step = issue_zero || issue_read;
  assign last_cell = (cell_index_q + 1'b1) == cell_total_q;
  assign last_read = issue_read && last_cell;

  // A dead fragment may still have reads of other chains in flight whose links would land in the
  // next fragment's chains, so its successor waits for them. After a clean last read the next
  // fragment loads in the same cycle, since every read still in flight ends its chain. An empty
  // kept fragment credits at its load, so it loads a cycle after a last read that credits too.
  assign reads_drained = request_empty && inflight_empty;
  assign load_empty_credit = desc_head.empty_credit;
  assign load_frag = (!frag_active_q || (last_read && !load_empty_credit)) && desc_valid &&
      frag_push_ready && (!dead_q || reads_drained);
  assign desc_pop = load_frag;

  // The last cell of each chain has no link to follow
  assign issue_chain_end = ChainCountW'(cell_index_q) + ChainCountW'(NumChains) >=
      ChainCountW'(cell_total_q);

  assign request_in = '{
          read: '{
              addr: issue_addr,
              chain_end: issue_chain_end,
              keep: frag_keep_q,
              cls: frag_cls_q
          },
          chain: issue_chain
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frag_active_q  <= 1'b0;
      frag_cls_q     <= '0;
      frag_keep_q    <= 1'b0;
      frag_credit_q  <= 1'b0;
      dead_q         <= 1'b0;
      cell_index_q   <= '0;
      cell_total_q   <= '0;
      chain_addr_q   <= '0;
      chain_ready_q  <= '0;
      chain_broken_q <= '0;
    end else begin
      // Load the next fragment's chain heads
      if (load_frag) begin
        frag_active_q  <= desc_head.active;
        frag_cls_q     <= desc_head.cls;
        frag_keep_q    <= desc_head.keep;
        frag_credit_q  <= desc_head.credit;
        dead_q         <= 1'b0;
        cell_index_q   <= '0;
        cell_total_q   <= desc_head.desc.cells;
        chain_addr_q   <= desc_head.desc.head;
        chain_ready_q  <= desc_head.chain_ready;
        chain_broken_q <= '0;
      end else begin
        // Step past the issued or unreachable cell
        if (issue_step) begin
          cell_index_q <= cell_index_q + 1'b1;
          if (last_cell) begin
            frag_active_q <= 1'b0;
          end
        end
        if (issue_zero) begin
          dead_q <= 1'b1;
        end

        // Follow the link of each returned cell that is not its chain's last
        for (int unsigned l = 0; l < NumReadSlots; l++) begin
          if (return_link[l]) begin
            chain_addr_q[inflight_head[l].chain]   <= rd_link_i[l].next;
            chain_ready_q[inflight_head[l].chain]  <= !rd_link_i[l].link_error;
            chain_broken_q[inflight_head[l].chain] <= rd_link_i[l].link_error;
          end
        end

        // Clear the chain just read, also when its link came back this cycle
        if (issue_read) begin
          chain_ready_q[issue_chain] <= 1'b0;
        end
      end
    end
  end

  // Credit a kept primary fragment once its last cell is read or found unreachable. The credit is
  // the descriptor's count, reached or not.
  assign frag_credit  = frag_credit_q && issue_step && last_cell;
  assign empty_credit = load_frag && load_empty_credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_out_valid_q <= 1'b0;
      credit_out_q       <= '0;
    end else begin
      credit_out_valid_q <= frag_credit || empty_credit;
      if (frag_credit) begin
        credit_out_q <= '{cls: frag_cls_q, cells: cell_total_q};
      end else if (empty_credit) begin
        credit_out_q <= '{cls: desc_head.cls, cells: '0};
      end
    end
  end

  assign credit_valid_o = credit_out_valid_q;
  assign credit_o = credit_out_q;

  // Pass each loaded fragment to the framing in order
  evb_fifo #(
      .Width(FragEntryW),
      .Depth(FragDepth)
  ) u_frag_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(load_frag),
      .push_ready_o(frag_push_ready),
      .push_data_i ({desc_head.port, desc_head.desc}),
      .pop_valid_o (frag_valid_o),
      .pop_ready_i (frag_ready_i),
      .pop_data_o  ({frag_port_o, frag_desc_o}),
      .count_o     (frag_count_unused),
      .full_o      (frag_full_unused),
      .empty_o     (frag_empty)
  );

  // Tag every cell in order, read or unreachable
  evb_fifo #(
      .Width(1),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(issue_step),
      .push_ready_o(tag_push_ready),
      .push_data_i (issue_zero),
      .pop_valid_o (tag_valid),
      .pop_ready_i (cell_pop),
      .pop_data_o  (tag_zero),
      .count_o     (tag_count_unused),
      .full_o      (tag_full_unused),
      .empty_o     (tag_empty)
  );

  // Hold the reads until the buffer grants them, offering the two oldest
  evb_pair_fifo #(
      .Width(RequestW),
      .Depth(RequestDepth)
  ) u_request_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i({1'b0, issue_read}),
      .push_ready_o(request_push_ready),
      .push_data_i ({request_in, request_in}),
      .pop_valid_o (rd_valid_o),
      .pop_ready_i (rd_ready_i),
      .pop_data_o  (request_head),
      .count_o     (request_count_unused),
      .empty_o     (request_empty)
  );

  // Remember the chain of every granted read until its link returns
  always_comb begin
    for (int unsigned l = 0; l < NumReadSlots; l++) begin
      rd_o[l] = request_head[l].read;
      granted[l] = rd_valid_o[l] && rd_ready_i[l];
      inflight_in[l] = '{chain: request_head[l].chain, chain_end: request_head[l].read.chain_end};
    end
  end

  evb_pair_fifo #(
      .Width(InflightW),
      .Depth(ReturnDepth)
  ) u_inflight_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(granted),
      .push_ready_o(inflight_push_ready),
      .push_data_i (inflight_in),
      .pop_valid_o (inflight_valid),
      .pop_ready_i (rd_link_valid_i),
      .pop_data_o  (inflight_head),
      .count_o     (inflight_count_unused),
      .empty_o     (inflight_empty)
  );

  // Keep returned cells until the framing has sent both halves. The buffer reports no link error
  // for the last cell of a chain.
  always_comb begin
    for (int unsigned l = 0; l < NumReadSlots; l++) begin
      data_in[l] = '{
          error: rd_return_i[l].data_error || rd_return_i[l].link_error,
          data: rd_return_i[l].data
      };
    end
  end

  evb_pair_fifo #(
      .Width(ReturnW),
      .Depth(ReturnDepth)
  ) u_data_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rd_return_valid_i),
      .push_ready_o(data_push_ready),
      .push_data_i (data_in),
      .pop_valid_o (data_valid),
      .pop_ready_i ({1'b0, cell_pop && !tag_zero}),
      .pop_data_o  (data_head),
      .count_o     (data_count_unused),
      .empty_o     (data_empty)
  );

  assign cell_valid_o = tag_valid && (tag_zero || data_valid[0]);
  assign cell_zero_o = tag_zero;
  assign cell_data_o = data_head[0].data;
  assign cell_error_o = !tag_zero && data_head[0].error;
  assign cell_pop = cell_valid_o && cell_ready_i;

  // Count reads from issue until their cell leaves, so returns always fit
  assign credit_take = issue_read;
  assign credit_give = cell_pop && !tag_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CreditW'(credit_take) - CreditW'(credit_give);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  assign unused = ^{frag_count_unused, tag_count_unused, request_count_unused,
                    inflight_count_unused, data_count_unused, desc_full_unused, frag_full_unused,
                    tag_full_unused, data_valid[1], data_head[1], request_push_ready[1]};
  /* verilator lint_on UNUSEDSIGNAL */

  // The next event may start once every descriptor of this one has returned
  assign ready_o = return_mask_q == '0;
  assign idle_o = (fetch_mask_q == '0) && (desc_pending_q == '0) && desc_empty &&
      !frag_active_q && frag_empty && tag_empty && request_empty && inflight_empty &&
      data_empty && (credits_q == '0) && !credit_out_valid_q;

  // Check the handshakes and the credit bound
  `EVB_ASSERT(DescReadHeld, desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && $stable
                            (desc_rd_port_o) && $stable(desc_rd_handle_o))
  `EVB_ASSERT(DescReturnExpected, desc_return_valid_i |-> (desc_pending_q != '0) && desc_push_ready)
  `EVB_ASSERT(CellReadHeld, rd_valid_o[0] && !rd_ready_i[0] |=> rd_valid_o[0] && $stable(rd_o[0]))
  `EVB_ASSERT(NextGrantedWithHead, rd_ready_i[1] |-> rd_ready_i[0])
  `EVB_ASSERT(NextLinkWithHead, rd_link_valid_i[1] |-> rd_link_valid_i[0])
  `EVB_ASSERT(NextReturnWithHead, rd_return_valid_i[1] |-> rd_return_valid_i[0])
  `EVB_ASSERT(LinkExpected, (rd_link_valid_i & ~inflight_valid) == '0)
  `EVB_ASSERT(ReturnFits, (rd_return_valid_i & ~data_push_ready) == '0)
  `EVB_ASSERT(InflightFits, (granted & ~inflight_push_ready) == '0)
  `EVB_ASSERT(TwoLinksTwoChains, (return_link == '1) |-> inflight_head[0].chain != inflight_head[1]
                                 .chain)
  `EVB_ASSERT(CreditsInRange, credits_q <= CreditW'(ReturnDepth))
  `EVB_ASSERT(StartWhenFetched, start_i |-> ready_o && (desc_pending_q == '0))
  `EVB_ASSERT(LinkOnlyInOwnFragment, (return_link != '0) |-> frag_active_q || dead_q)
  `EVB_ASSERT(
      ChainReadyOnlyBeforeEnd,
      frag_active_q && !dead_q |-> !(chain_ready_q[issue_chain] && chain_broken_q[issue_chain]))
  `EVB_ASSERT(DescActiveMatchesCells,
              desc_valid |-> desc_head.active == (desc_head.desc.cells != '0))
  `EVB_ASSERT(DescEmptyCreditMatches,
              desc_valid |-> desc_head.empty_credit == (desc_head.credit && !desc_head.active))
  `EVB_ASSERT(
      DescCellsMatchWords,
      desc_valid |-> 32'(desc_head.desc.cells) * CellWords - 32'(desc_head.desc.stored_words) < CellWords)
  `EVB_ASSERT_KNOWN(ControlKnown, {desc_rd_valid_o, rd_valid_o, frag_valid_o, cell_valid_o, idle_o,
                                   credit_valid_o})

  // Check the keep reads and the class credits
  `EVB_ASSERT(OneCreditSource, !(frag_credit && empty_credit))
  `EVB_ASSERT(CreditOnlyKept, frag_credit_q |-> frag_keep_q)
  `EVB_ASSERT(CreditOnlyPrimary, start_i && start_copy_i |=> !credit_q)

`ifndef SYNTHESIS
  // Count the kept primary fragments loaded against the credits given
  int unsigned credits_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_owed_q <= 0;
    end else begin
      credits_owed_q <= credits_owed_q + ((load_frag && desc_head.credit) ? 1 : 0) -
          (credit_valid_o ? 1 : 0);
    end
  end

  `EVB_ASSERT(CreditOnlyForOwedFragment, credit_valid_o |-> credits_owed_q != 0)
  `EVB_ASSERT(CreditsOwedBounded, credits_owed_q <= 2)
  `EVB_ASSERT(NoCreditOwedWhenIdle, idle_o |-> credits_owed_q == 0)
`endif

  `EVB_COVER(KeptFragmentCreditedAfterEarlyEnd, frag_credit && issue_zero)
  `EVB_COVER(EmptyKeptFragmentCredited, empty_credit)
  `EVB_COVER(TwoLinksOneCycle, rd_link_valid_i == '1)
  `EVB_ASSERT_INIT(ReturnDepthFitsChains, ReturnDepth >= NumChains)
  `EVB_ASSERT_INIT(RequestsCoverChains, RequestDepth >= NumChains)

endmodule
