// Single-port RAM wrapper

`include "evb_assert.svh"

module evb_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned CopyFanout = 8,
    parameter bit RegisterOutput = 1'b1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam evb_ram_pkg::tiling_t Tiling = evb_ram_pkg::plan_tiling(
      Depth, Width, evb_ram_pkg::PortsReadOrWrite
  );
  localparam int unsigned TileWidth = Tiling.tile_width;

  logic access_read_q;
  logic [AddrWidth-1:0] access_addr_q;
  logic [Tiling.rows-1:0][Tiling.padded_width-1:0] tile_rdata;

  // Register the request; the array or the macros act on it a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_read_q <= 1'b0;
    end else begin
      access_read_q <= req_i && !we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    access_addr_q <= addr_i;
  end

  if (Tiling.use_flops) begin : gen_flops
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] fetch_q;
    logic write_q;
    logic [Width-1:0] wdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
      end else begin
        write_q <= req_i && we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      wdata_q <= wdata_i;
    end

    // Write, or read one cycle ahead of the output register
    always_ff @(posedge clk_i) begin
      if (write_q) begin
        memory_q[access_addr_q] <= wdata_q;
      end
      if (access_read_q) begin
        fetch_q <= memory_q[access_addr_q];
      end
    end

    assign tile_rdata = fetch_q;

  end else begin : gen_macros
    localparam int unsigned TileAddrWidth = Tiling.tile_addr_width;
    localparam int unsigned RowWidth = Tiling.row_width;
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned Columns = Tiling.columns;
    localparam int unsigned GroupColumns = (CopyFanout >= Rows) ? CopyFanout / Rows : 1;
    localparam int unsigned Groups = (Columns + GroupColumns - 1) / GroupColumns;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [Rows-1:0] tile_enable;
    logic [Groups-1:0][Rows-1:0] enable_q;
    logic [Groups-1:0] write_q;
    logic [Groups-1:0][TileAddrWidth-1:0] tile_addr_q;
    logic [Tiling.padded_width-1:0] tile_wdata_q;

    // Split the address into a tile row and a word within the tile
    assign tile_addr = TileAddrWidth'(32'(addr_i));

    if (Rows > 1) begin : gen_rows
      assign row = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : gen_one_row
      assign row = '0;
    end

    always_comb begin
      for (int unsigned r = 0; r < Rows; r++) begin
        tile_enable[r] = req_i && (Rows == 1 || row == RowWidth'(r));
      end
    end

    // Give each group of columns its own copy of the control and address
    // registers, so that no register drives more than CopyFanout macros. The
    // keep attribute stops synthesis from joining the equal copies again.
    for (genvar g = 0; g < Groups; g++) begin : gen_copy
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          enable_q[g] <= '0;
        end else begin
          enable_q[g] <= tile_enable;
        end
      end

      (* keep *)
      always_ff @(posedge clk_i) begin
        write_q[g]     <= we_i;
        tile_addr_q[g] <= tile_addr;
      end
    end

    always_ff @(posedge clk_i) begin
      tile_wdata_q <= Tiling.padded_width'({1'b0, wdata_i});
    end

    // Instantiate the tiles of the chosen macro
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Tiling.columns; c++) begin : gen_column
        case (Tiling.macro)
          evb_ram_pkg::Ram128x64: begin : gen_128x64
            fakeram7_128x64 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram2048x39: begin : gen_2048x39
            fakeram7_2048x39 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram256x256: begin : gen_256x256
            fakeram7_256x256 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram256x32: begin : gen_256x32
            fakeram7_256x32 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram256x34: begin : gen_256x34
            fakeram7_256x34 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram64x21: begin : gen_64x21
            fakeram7_64x21 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram64x25: begin : gen_64x25
            fakeram7_64x25 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram64x256: begin : gen_64x256
            fakeram7_64x256 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
          evb_ram_pkg::Ram64x28: begin : gen_64x28
            fakeram7_64x28 macro (
                .clk    (clk_i),
                .ce_in  (enable_q[c/GroupColumns][r]),
                .we_in  (write_q[c/GroupColumns]),
                .addr_in(tile_addr_q[c/GroupColumns]),
                .wd_in  (tile_wdata_q[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
            );
          end
        endcase
      end
    end

    `EVB_ASSERT_INIT(RamShapeMapsToMacros, Tiling.macro != evb_ram_pkg::NoMacro)
  end

  // Select the row that was read, and register it unless the user takes the
  // macro output directly
  evb_ram_read_stage #(
      .Width         (Width),
      .AddrWidth     (AddrWidth),
      .Rows          (Tiling.rows),
      .TileAddrWidth (Tiling.tile_addr_width),
      .PaddedWidth   (Tiling.padded_width),
      .RegisterOutput(RegisterOutput)
  ) read_stage (
      .clk_i       (clk_i),
      .read_i      (access_read_q),
      .raddr_i     (access_addr_q),
      .tile_rdata_i(tile_rdata),
      .rdata_o     (rdata_o)
  );

  // Check the request
  `EVB_ASSERT_KNOWN(RequestKnown, req_i)
  `EVB_ASSERT(AccessKnown, req_i |-> !$isunknown({we_i, addr_i}))

  if (Depth < (2 ** AddrWidth)) begin : gen_addr_range
    `EVB_ASSERT(AddrInRange, req_i |-> addr_i < AddrWidth'(Depth))
  end

  `EVB_ASSERT_INIT(SizePositive, Depth >= 1 && Width >= 1)

endmodule
