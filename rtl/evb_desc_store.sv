// Fragment descriptor banks

`include "evb_assert.svh"

module evb_desc_store
  import evb_pkg::*;
  import evb_ingress_pkg::*;
#(
    parameter int unsigned NumReaders = NumDests + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Writes, one bank per port
    input  port_mask_t                   wr_valid_i,
    input  handle_t       [NumPorts-1:0] wr_handle_i,
    input  desc_t         [NumPorts-1:0] wr_i,
    output port_mask_t                   wr_ready_o,
    input  desc_pending_t [NumPorts-1:0] pending_i,

    // Reads, returned in order per reader
    input  logic    [NumReaders-1:0] rd_valid_i,
    input  port_t   [NumReaders-1:0] rd_port_i,
    input  handle_t [NumReaders-1:0] rd_handle_i,
    output logic    [NumReaders-1:0] rd_ready_o,
    output logic    [NumReaders-1:0] return_valid_o,
    output desc_t   [NumReaders-1:0] return_o
);

  localparam int unsigned ReaderW = NumReaders > 1 ? $clog2(NumReaders) : 1;
  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned ReadLatency = evb_ram_pkg::single_port_latency(1'b0);

  typedef logic [NumReaders-1:0] reader_mask_t;

  typedef struct packed {
    logic  valid;
    port_t bank;
  } return_stage_t;

  // Per-bank arbitration of the reads
  reader_mask_t  [  NumPorts-1:0]                  pending_hit;
  reader_mask_t  [  NumPorts-1:0]                  request;
  reader_mask_t  [  NumPorts-1:0]                  grant;
  logic          [  NumPorts-1:0]                  grant_valid;
  logic          [  NumPorts-1:0][    ReaderW-1:0] grant_index_unused;
  handle_t       [  NumPorts-1:0]                  ram_addr;
  logic          [  NumPorts-1:0][      DescW-1:0] ram_rdata;

  // Returns
  logic          [NumReaders-1:0]                  fire;
  return_stage_t [NumReaders-1:0][ReadLatency-1:0] stage_q;
  logic          [NumReaders-1:0]                  return_valid_q;
  desc_t         [NumReaders-1:0]                  return_q;

  // The port write always takes its bank, so a pending descriptor does not wait on the
  // output reads. A port writes at most one descriptor per fragment, which leaves its bank
  // to the reads in at least three cycles of four.
  for (genvar b = 0; b < NumPorts; b++) begin : gen_bank
    // Refuse a read of a descriptor that is closed and not yet written, as if another reader had
    // won the bank. While a second one waits behind it, the whole bank is refused, which keeps
    // one handle compare per reader in front of the arbiter.
    always_comb begin
      for (int unsigned r = 0; r < NumReaders; r++) begin
        pending_hit[b][r] = pending_i[b].back_valid && (rd_handle_i[r] == pending_i[b].back_handle);
      end
    end

    // Collect the reads for this bank
    always_comb begin
      for (int unsigned r = 0; r < NumReaders; r++) begin
        request[b][r] = rd_valid_i[r] && rd_port_i[r] == port_t'(b) && !wr_valid_i[b] &&
            !pending_hit[b][r] && !pending_i[b].front_valid;
      end
    end

    evb_rr_arb #(
        .Num(NumReaders)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (request[b]),
        .advance_i  (1'b1),
        .gnt_o      (grant[b]),
        .gnt_valid_o(grant_valid[b]),
        .gnt_index_o(grant_index_unused[b])
    );

    // Select the address of the write or the granted read
    always_comb begin
      ram_addr[b] = wr_handle_i[b];
      for (int unsigned r = 0; r < NumReaders; r++) begin
        if (grant[b][r]) begin
          ram_addr[b] = rd_handle_i[r];
        end
      end
    end

    evb_ram_1rw #(
        .Depth         (NumHandles),
        .Width         (DescW),
        .RegisterOutput(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (wr_valid_i[b] || grant_valid[b]),
        .we_i   (wr_valid_i[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(wr_i[b]),
        .rdata_o(ram_rdata[b])
    );

    assign wr_ready_o[b] = 1'b1;
  end

  // Accept a read when its bank grants it
  always_comb begin
    for (int unsigned r = 0; r < NumReaders; r++) begin
      rd_ready_o[r] = rd_valid_i[r] && grant[rd_port_i[r]][r];
      fire[r]       = rd_valid_i[r] && rd_ready_o[r];
    end
  end

  // Track each read through the RAM latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q        <= '0;
      return_valid_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumReaders; r++) begin
        stage_q[r][0].valid <= fire[r];
        stage_q[r][0].bank  <= rd_port_i[r];
        for (int unsigned k = 1; k < ReadLatency; k++) begin
          stage_q[r][k] <= stage_q[r][k-1];
        end
        return_valid_q[r] <= stage_q[r][ReadLatency-1].valid;
      end
    end
  end

  // Register the returned descriptor of each reader
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NumReaders; r++) begin
      if (stage_q[r][ReadLatency-1].valid) begin
        return_q[r] <= ram_rdata[stage_q[r][ReadLatency-1].bank];
      end
    end
  end

  assign return_valid_o = return_valid_q;
  assign return_o       = return_q;

  // Check the handshakes
  for (genvar b = 0; b < NumPorts; b++) begin : gen_write_checks
    `EVB_ASSERT(ReadNeverMeetsWrite, grant_valid[b] |-> !wr_valid_i[b])
    `EVB_ASSERT(SecondPendingMovesUp,
                pending_i[b].front_valid && !pending_i[b].back_valid |=> pending_i[b].back_valid)
  end
  for (genvar r = 0; r < NumReaders; r++) begin : gen_read_checks
    `EVB_ASSERT(NoReadOfPending,
                rd_ready_o[r] |->
                    !(pending_i[rd_port_i[r]].back_valid &&
                      rd_handle_i[r] == pending_i[rd_port_i[r]].back_handle) &&
                    !(pending_i[rd_port_i[r]].front_valid &&
                      rd_handle_i[r] == pending_i[rd_port_i[r]].front_handle))
    `EVB_ASSERT(ReadHeld,
                rd_valid_i[r] && !rd_ready_o[r] |=> rd_valid_i[r] && $stable(
                    rd_port_i[r]
                ) && $stable(
                    rd_handle_i[r]
                ))
  end

`ifndef SYNTHESIS
  // Count the reads of each reader still to return
  for (genvar r = 0; r < NumReaders; r++) begin : gen_return_checks
    int unsigned outstanding_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= 0;
      end else begin
        outstanding_q <= outstanding_q + 32'(fire[r]) - 32'(return_valid_o[r]);
      end
    end

    `EVB_ASSERT(ReturnFollowsRead, return_valid_o[r] |-> outstanding_q != 0)
    `EVB_ASSERT(ReturnsWithinLatency, outstanding_q <= ReadLatency + 1)
  end
`endif

  `EVB_ASSERT(ReadyOnlyWhenValid, (rd_ready_o & ~rd_valid_i) == '0)
  `EVB_ASSERT_KNOWN(ControlKnown, {wr_ready_o, rd_ready_o, return_valid_o, grant_valid})

endmodule
