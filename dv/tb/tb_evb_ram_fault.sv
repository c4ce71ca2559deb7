// Stored-bit faults in the RAM macro models

// Bind one module into every macro model. It registers the model's memory with
// the testbench and carries out the searches, reads and bit flips that the
// testbench posts, between clock edges.
`define TB_RAM_FAULT(MACRO, DEPTH, WIDTH) \
module tb_fault_``MACRO; \
  int slot; \
  logic [WIDTH-1:0] row_value; \
  initial slot = tb_evb_top.ram_register($sformatf("%m"), DEPTH, WIDTH); \
  always @(tb_evb_top.ram_request) begin \
    if (tb_evb_top.ram_op == tb_evb_top.RamOpSearch) begin \
      for (int row = 0; row < DEPTH; row++) begin \
        row_value = MACRO.memory_q[row]; \
        for (int offset = 0; offset + 32 <= WIDTH; offset += 8) begin \
          if (row_value[offset+:32] === tb_evb_top.ram_pattern) tb_evb_top.ram_hit(slot, row, offset); \
        end \
      end \
    end else if (tb_evb_top.ram_target == slot && tb_evb_top.ram_row < DEPTH) begin \
      if (tb_evb_top.ram_op == tb_evb_top.RamOpFlip && tb_evb_top.ram_bit < WIDTH) begin \
        MACRO.memory_q[tb_evb_top.ram_row][tb_evb_top.ram_bit] = \
            ~MACRO.memory_q[tb_evb_top.ram_row][tb_evb_top.ram_bit]; \
      end \
      tb_evb_top.ram_value = 256'(MACRO.memory_q[tb_evb_top.ram_row]); \
    end \
  end \
endmodule \
bind MACRO tb_fault_``MACRO fault ();

`TB_RAM_FAULT(fakeram7_128x64, 128, 64)
`TB_RAM_FAULT(fakeram7_2048x39, 2048, 39)
`TB_RAM_FAULT(fakeram7_256x256, 256, 256)
`TB_RAM_FAULT(fakeram7_256x32, 256, 32)
`TB_RAM_FAULT(fakeram7_256x34, 256, 34)
`TB_RAM_FAULT(fakeram7_64x21, 64, 21)
`TB_RAM_FAULT(fakeram7_64x25, 64, 25)
`TB_RAM_FAULT(fakeram7_64x256, 64, 256)
`TB_RAM_FAULT(fakeram7_64x28, 64, 28)
`TB_RAM_FAULT(fakeregfile_128x64, 128, 64)
`TB_RAM_FAULT(fakeregfile_32x46, 32, 46)
`TB_RAM_FAULT(fakeregfile_64x64, 64, 64)
