// RAM read select and output register

`include "evb_assert.svh"

module evb_ram_read_stage #(
    parameter  int unsigned Width          = 32,
    parameter  int unsigned AddrWidth      = 6,
    parameter  int unsigned Rows           = 1,
    parameter  int unsigned TileAddrWidth  = 1,
    parameter  int unsigned PaddedWidth    = Width,
    parameter  bit          RegisterOutput = 1'b1,
    localparam int unsigned RowWidth       = (Rows > 1) ? $clog2(Rows) : 1
) (
    // A single row taken straight from the macros needs no clock
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                  clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  read_i,
    input  logic [AddrWidth-1:0]                  raddr_i,
    input  logic [     Rows-1:0][PaddedWidth-1:0] tile_rdata_i,
    output logic [    Width-1:0]                  rdata_o
);

  logic [PaddedWidth-1:0] selected;

  if (Rows > 1) begin : gen_rows
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;
    logic [(2**RowWidth)-1:0][PaddedWidth-1:0] row_rdata;

    assign row = RowWidth'(raddr_i >> TileAddrWidth);

    // Tie off the rows past the last tile so the select never reads past the end
    always_comb begin
      row_rdata = '0;
      row_rdata[Rows-1:0] = tile_rdata_i;
    end

    // Remember which row was read, and select it after the macro registers
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        row_q <= row;
      end
    end

    assign selected = row_rdata[row_q];

  end else begin : gen_one_row
    logic unused_raddr;

    assign unused_raddr = ^raddr_i;
    assign selected = tile_rdata_i[0];
  end

  if (PaddedWidth > Width) begin : gen_padding
    logic unused_padding;
    assign unused_padding = ^selected[PaddedWidth-1:Width];
  end

  if (RegisterOutput) begin : gen_register
    logic             read_q;
    logic [Width-1:0] rdata_q;

    // Register the read data once more and hold it until the next read.
    // read_q has no reset because the port has none, and only the data
    // register depends on it.
    always_ff @(posedge clk_i) begin
      read_q <= read_i;
      if (read_q) begin
        rdata_q <= selected[Width-1:0];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_direct
    logic unused_read;

    assign unused_read = read_i;
    assign rdata_o = selected[Width-1:0];
  end

  `EVB_ASSERT_INIT(PaddingCoversWidth, PaddedWidth >= Width)

endmodule
