// RAM check at one size

module tb_evb_ram_lane #(
    parameter int unsigned Depth          = 64,
    parameter int unsigned Width          = 32,
    parameter bit          TwoPort        = 1'b0,
    parameter bit          RegisterOutput = 1'b1,
    parameter int unsigned CopyFanout     = 8
) (
    input  logic clk_i,
    input  int   cycles_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam string Kind = TwoPort ? "1R1W" : (RegisterOutput ? "1RW" : "1RW direct");

  // Edges from a request to its read data: a two-port RAM reads at the first
  // and registers the macro output at the second; a single-port RAM
  // registers the request first, and takes the macro output directly when
  // told to
  localparam int unsigned Latency = TwoPort ? 2 : (RegisterOutput ? 3 : 2);

  logic read;
  logic write;
  logic [AddrWidth-1:0] raddr;
  logic [AddrWidth-1:0] waddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic [Width-1:0] reference[Depth];
  bit written[Depth];
  logic [Width-1:0] stage_data[Latency-1];
  bit stage_valid[Latency-1];
  bit stage_known[Latency-1];
  logic [Width-1:0] output_data;
  bit output_known;
  int unsigned window;
  int collisions;

  if (TwoPort) begin : gen_two_port
    evb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) dut (
        .clk_i  (clk_i),
        .re_i   (read),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (write),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
  end else begin : gen_single_port
    // Drive the read address, which the stimulus keeps equal to the write address
    evb_ram_1rw #(
        .Depth         (Depth),
        .Width         (Width),
        .RegisterOutput(RegisterOutput),
        .CopyFanout    (CopyFanout)
    ) dut (
        .clk_i  (clk_i),
        .rst_ni (1'b1),
        .req_i  (read || write),
        .we_i   (write),
        .addr_i (raddr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < Width; i += 32) begin
      value = (value << 32) | Width'($urandom());
    end
    return value;
  endfunction

  // Pick an address, often from a small window so reads hit recent writes
  function automatic logic [AddrWidth-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return AddrWidth'($urandom_range(Depth - 1));
    end
    return AddrWidth'((window + $urandom_range(7)) % Depth);
  endfunction

  // Draw a read or a write for the single port
  task automatic draw_single_port();
    bit request;
    bit write_request;
    request = ($urandom_range(99) < 70);
    write_request = ($urandom_range(1) == 0);
    read = request && !write_request;
    write = request && write_request;
    raddr = random_addr();
    waddr = raddr;
  endtask

  // Draw both ports, sometimes to one address
  task automatic draw_two_port();
    read  = ($urandom_range(99) < 60);
    write = ($urandom_range(99) < 60);
    raddr = random_addr();
    waddr = ($urandom_range(9) == 0) ? raddr : random_addr();
    if (read && write && raddr == waddr) begin
      collisions++;
    end
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    collisions = 0;
    read = 1'b0;
    write = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    foreach (stage_valid[k]) begin
      stage_valid[k] = 1'b0;
      stage_known[k] = 1'b0;
    end
    output_known = 1'b0;
    window = 0;
    foreach (written[i]) written[i] = 1'b0;
    $display("tb_evb_ram: %s %0d x %0d, %0d bits, read data after %0d edges", Kind, Depth, Width,
             Depth * Width, Latency);

    for (int cycle = 0; cycle < cycles_i; cycle++) begin
      @(negedge clk_i);

      // Compare the output with the model of the read pipeline
      if (output_known) begin
        checks_o++;
        if (rdata !== output_data) begin
          errors_o++;
          $error("%s %0d x %0d cycle %0d: read data %h, expected %h", Kind, Depth, Width, cycle,
                 rdata, output_data);
        end
      end

      // Drive the next request
      if (cycle % 512 == 0) begin
        window = $urandom_range(Depth - 1);
      end
      if (TwoPort) begin
        draw_two_port();
      end else begin
        draw_single_port();
      end
      wdata = random_word();

      @(posedge clk_i);

      // Advance the model: read data appears Latency edges after the request
      // and holds until the next read's data, and a read sees the array
      // before this request's write
      if (stage_valid[Latency-2]) begin
        output_data  = stage_data[Latency-2];
        output_known = stage_known[Latency-2];
      end
      for (int k = Latency - 2; k > 0; k--) begin
        stage_valid[k] = stage_valid[k-1];
        stage_data[k]  = stage_data[k-1];
        stage_known[k] = stage_known[k-1];
      end
      stage_valid[0] = read;
      if (read) begin
        stage_data[0]  = reference[raddr];
        stage_known[0] = written[raddr];
      end
      if (write) begin
        reference[waddr] = wdata;
        written[waddr]   = 1'b1;
      end
    end
    if (TwoPort) begin
      $display("tb_evb_ram: %s %0d x %0d, %0d same-address collisions", Kind, Depth, Width,
               collisions);
    end
    done_o = 1'b1;
  end

endmodule
