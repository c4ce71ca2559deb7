// RAM macro shapes and tiling

package evb_ram_pkg;

  // Keep arrays up to the layout flow's 4,096-bit memory limit in flops
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroCountMax = 64;

  // Cycles from a request of a single-port RAM to its read data. The request
  // is registered ahead of the macro, and the macro output is registered
  // once more where the user asks for it.
  function automatic int unsigned single_port_latency(bit register_output);
    return register_output ? 3 : 2;
  endfunction

  // Macros of the PDK, one-port before 1R1W
  typedef enum int unsigned {
    Ram128x64,
    Ram2048x39,
    Ram256x256,
    Ram256x32,
    Ram256x34,
    Ram64x21,
    Ram64x25,
    Ram64x256,
    Ram64x28,
    Regfile128x64,
    Regfile32x46,
    Regfile64x64,
    NoMacro
  } macro_e;

  localparam int unsigned NumMacros = NoMacro;

  typedef enum logic {
    PortsReadOrWrite  = 1'b0,
    PortsReadAndWrite = 1'b1
  } macro_ports_e;

  localparam macro_ports_e MacroPorts[NumMacros] = '{
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadOrWrite,
      PortsReadAndWrite,
      PortsReadAndWrite,
      PortsReadAndWrite
  };
  localparam int unsigned MacroDepth[NumMacros] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      128,
      32,
      64
  };
  localparam int unsigned MacroWidth[NumMacros] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      64,
      46,
      64
  };

  // Macro footprints are in nm, and the halo matches the placement setting
  localparam longint unsigned HaloNm = 2000;
  localparam longint unsigned MacroSizeX[NumMacros] = '{
      16720,
      20330,
      33250,
      8360,
      8930,
      5510,
      13110,
      33250,
      14630,
      8360,
      6080,
      8360
  };
  localparam longint unsigned MacroSizeY[NumMacros] = '{
      21600,
      166600,
      84000,
      42000,
      42000,
      11200,
      6000,
      46800,
      6000,
      33600,
      16800,
      28000
  };

  // Array of tiles that holds one RAM
  typedef struct packed {
    logic        use_flops;
    macro_e      macro;
    int unsigned tile_depth;
    int unsigned tile_width;
    int unsigned rows;
    int unsigned columns;
    int unsigned tile_addr_width;
    int unsigned row_width;
    int unsigned padded_width;
  } tiling_t;

  function automatic int unsigned tiles(int unsigned need, int unsigned size);
    return (need + size - 1) / size;
  endfunction

  // Pick the macro with the smallest footprint, halo included
  function automatic macro_e best_macro(int unsigned depth, int unsigned width,
                                        macro_ports_e ports);
    longint unsigned best_cost;
    longint unsigned cost;
    macro_e best;
    int unsigned count;
    best = NoMacro;
    best_cost = '1;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      count = tiles(depth, MacroDepth[m]) * tiles(width, MacroWidth[m]);
      cost  = longint'(count) * (MacroSizeX[m] + 2 * HaloNm) * (MacroSizeY[m] + 2 * HaloNm);
      if (MacroPorts[m] == ports && count <= MacroCountMax && cost < best_cost) begin
        best = macro_e'(m);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Lay out a RAM of the given size in flops or in tiles of one macro
  function automatic tiling_t plan_tiling(int unsigned depth, int unsigned width,
                                          macro_ports_e ports);
    tiling_t tiling;
    tiling.use_flops = (depth * width <= FlopBitsMax);
    tiling.macro = tiling.use_flops ? NoMacro : best_macro(depth, width, ports);

    // Give a RAM without a macro one tile of its own width
    if (tiling.macro == NoMacro) begin
      tiling.tile_depth = 2;
      tiling.tile_width = width;
      tiling.rows = 1;
      tiling.columns = 1;
    end else begin
      tiling.tile_depth = MacroDepth[tiling.macro];
      tiling.tile_width = MacroWidth[tiling.macro];
      tiling.rows = tiles(depth, tiling.tile_depth);
      tiling.columns = tiles(width, tiling.tile_width);
    end

    tiling.tile_addr_width = $clog2(tiling.tile_depth);
    tiling.row_width = (tiling.rows > 1) ? $clog2(tiling.rows) : 1;
    tiling.padded_width = tiling.columns * tiling.tile_width;
    return tiling;
  endfunction

endpackage
