// Shadowed and active configuration

`include "evb_assert.svh"

module evb_csr_cfg
  import evb_pkg::*;
#(
    localparam int unsigned GlobalWords = 17,
    localparam int unsigned ClassWords  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Write offered in the setup phase
    input logic                setup_write_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,

    // Shadowed write taken in the access phase
    input logic                write_i,
    input logic [ApbAddrW-1:0] write_addr_i,

    // Register words for reads
    output logic [GlobalWords-1:0][  ApbDataW-1:0]               global_word_o,
    output logic [ NumClasses-1:0][ClassWords-1:0][ApbDataW-1:0] class_word_o,

    // Active copy
    input  logic load_i,
    output cfg_t cfg_o
);

  // Count fields keep the widths of the full build in every build
  localparam int unsigned RegCellsW = 16;
  localparam int unsigned RegHandlesW = 10;
  localparam int unsigned RegCamW = 4;

  localparam logic [3:0] RegionGlobalCfg = RegPortEnable[11:8];

  // Cell sums are kept wide enough that an oversized setting cannot wrap
  localparam int unsigned ProductW = FragCellsW + PortCountW;
  localparam int unsigned WideW = ((ProductW > RegCellsW) ? ProductW : RegCellsW) + 2;

  typedef logic [WideW-1:0] wide_cells_t;
  typedef logic [PortCountW-1:0] port_count_t;
  typedef logic [RegCellsW-1:0] reg_cells_t;
  typedef logic [RegHandlesW-1:0] reg_handles_t;
  typedef logic [RegCamW-1:0] reg_cam_t;
  typedef logic [ApbDataW-1:0] apb_word_t;
  typedef logic [PrescaleW-1:0] prescale_t;

  typedef struct packed {
    reg_cells_t                  xoff_cells;
    reg_cells_t                  xon_cells;
    reg_cells_t                  headroom_cells;
    reg_handles_t                handles_xoff;
    reg_handles_t                handles_xon;
    reg_cam_t                    cam_xoff;
    reg_cells_t [NumClasses-1:0] reserved_cells;
    reg_cells_t                  mon_cells;
    reg_cells_t                  spy_cells;
  } count_fields_t;

  // Shadow reset values of the shadowed registers
  function automatic cfg_t reset_shadow();
    cfg_t shadow;
    shadow                = '0;
    shadow.port_enable    = '1;
    shadow.mode           = ModeData;
    shadow.dest_enable    = '1;
    shadow.orphan_wait    = 16'(OrphanWaitReset);
    shadow.bcid_max       = bcid_t'(BcidMaxReset);
    shadow.xoff_cells     = cell_count_t'(XoffCellsReset);
    shadow.xon_cells      = cell_count_t'(XonCellsReset);
    shadow.headroom_cells = cell_count_t'(HeadroomCellsReset);
    shadow.busy_min_time  = 16'(BusyMinTimeReset);
    shadow.handles_xoff   = handle_count_t'(HandlesXoffReset);
    shadow.handles_xon    = handle_count_t'(HandlesXonReset);
    shadow.cam_xoff       = cam_count_t'(CamXoffReset);
    shadow.id_window      = id_window_t'(IdWindowReset);
    shadow.mon_dest       = '0;
    shadow.mon_cells      = cell_count_t'(MonCellsReset);
    shadow.mon_quantum    = 16'(MonQuantumReset);
    shadow.spy_cells      = cell_count_t'(SpyCellsReset);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      shadow.cls[c].lossless        = 1'b1;
      shadow.cls[c].id_ordered      = 1'b0;
      shadow.cls[c].policy          = PolicyModulo;
      shadow.cls[c].forward_partial = 1'b1;
      shadow.cls[c].alpha_log2      = '0;
      shadow.cls[c].expected        = '1;
      shadow.cls[c].timeout         = timeout_t'(TimeoutReset);
      shadow.cls[c].frag_max_cells  = frag_cells_t'(FragMaxCellsReset);
      shadow.cls[c].reserved_cells  = '0;
      shadow.cls[c].quantum         = 16'(QuantumReset);
      shadow.cls[c].mon_prescale    = '0;
    end
    return shadow;
  endfunction

  // Count fields at reset
  function automatic count_fields_t reset_counts();
    count_fields_t counts;
    counts                = '0;
    counts.xoff_cells     = reg_cells_t'(XoffCellsReset);
    counts.xon_cells      = reg_cells_t'(XonCellsReset);
    counts.headroom_cells = reg_cells_t'(HeadroomCellsReset);
    counts.handles_xoff   = reg_handles_t'(HandlesXoffReset);
    counts.handles_xon    = reg_handles_t'(HandlesXonReset);
    counts.cam_xoff       = reg_cam_t'(CamXoffReset);
    counts.mon_cells      = reg_cells_t'(MonCellsReset);
    counts.spy_cells      = reg_cells_t'(SpyCellsReset);
    return counts;
  endfunction

  // Saturate a count field to the width of the build
  function automatic cell_count_t fit_cells(reg_cells_t value);
    logic over;
    over = 1'b0;
    for (int unsigned b = CellCountW; b < RegCellsW; b++) begin
      over = over | value[b];
    end
    return over ? '1 : value[CellCountW-1:0];
  endfunction

  function automatic handle_count_t fit_handles(reg_handles_t value);
    logic over;
    over = 1'b0;
    for (int unsigned b = HandleCountW; b < RegHandlesW; b++) begin
      over = over | value[b];
    end
    return over ? '1 : value[HandleCountW-1:0];
  endfunction

  function automatic cam_count_t fit_cam(reg_cam_t value);
    logic over;
    over = 1'b0;
    for (int unsigned b = CamCountW; b < RegCamW; b++) begin
      over = over | value[b];
    end
    return over ? '1 : value[CamCountW-1:0];
  endfunction

  // Zero the count fields of a shadow, which counts_q holds instead
  function automatic cfg_t clear_counts(cfg_t value);
    cfg_t cleared;
    cleared                = value;
    cleared.xoff_cells     = '0;
    cleared.xon_cells      = '0;
    cleared.headroom_cells = '0;
    cleared.handles_xoff   = '0;
    cleared.handles_xon    = '0;
    cleared.cam_xoff       = '0;
    cleared.mon_cells      = '0;
    cleared.spy_cells      = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      cleared.cls[c].reserved_cells = '0;
    end
    return cleared;
  endfunction

  // Count the ports of a mask
  function automatic port_count_t count_ports(port_mask_t mask);
    port_count_t count;
    count = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      count = count + port_count_t'(mask[p]);
    end
    return count;
  endfunction

  // Multiply the fragment share by the port count with shifts and adds
  function automatic wide_cells_t event_cells(frag_cells_t share, port_count_t ports);
    wide_cells_t sum;
    sum = '0;
    for (int unsigned bit_index = 0; bit_index < PortCountW; bit_index++) begin
      if (ports[bit_index]) begin
        sum = sum + (wide_cells_t'(share) << bit_index);
      end
    end
    return sum;
  endfunction

  // Reserve at least one maximum event for an enabled lossless class
  function automatic wide_cells_t effective_cells(logic lossless, port_count_t ports,
                                                  cell_count_t reserved, wide_cells_t max_event);
    wide_cells_t effective;
    effective = wide_cells_t'(reserved);
    if (lossless && (ports != '0) && (max_event > effective)) begin
      effective = max_event;
    end
    return effective;
  endfunction

  // Clamp a wide cell count to the field width
  function automatic cell_count_t clamp_cells(wide_cells_t cells);
    localparam wide_cells_t FieldMax = wide_cells_t'({CellCountW{1'b1}});
    return (cells > FieldMax) ? cell_count_t'(FieldMax) : cell_count_t'(cells);
  endfunction

  // Count enabled destinations, with destination 0 alone when none is set
  function automatic dest_mask_t active_dests(dest_mask_t mask);
    return (mask == '0) ? dest_mask_t'(1) : mask;
  endfunction

  function automatic logic [2:0] count_dests(dest_mask_t mask);
    logic [2:0] count;
    count = '0;
    for (int unsigned d = 0; d < NumDests; d++) begin
      count = count + 3'(mask[d]);
    end
    return count;
  endfunction

  // Check the ID window against its range
  function automatic logic window_in_range(id_window_t window);
    return (window != '0) && (window <= id_window_t'(IdWindowMax));
  endfunction

  // Check the monitoring destination and cap
  function automatic logic monitor_invalid(prescale_t [NumClasses-1:0] prescale,
                                           dest_mask_t dest_enable, dest_t mon_dest,
                                           reg_cells_t mon_cells);
    logic monitored;
    dest_mask_t enabled;
    monitored = 1'b0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      monitored = monitored | (prescale[c] != '0);
    end
    enabled = active_dests(dest_enable);
    return (monitored && !enabled[mon_dest]) || (mon_cells > reg_cells_t'(NumCells));
  endfunction

  // Check the spy's cap against the buffer
  function automatic logic spy_invalid(reg_cells_t spy_cells);
    return spy_cells > reg_cells_t'(NumCells);
  endfunction

  // Gather the prescales of a shadow
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic prescale_t [NumClasses-1:0] prescales(cfg_t shadow);
    prescale_t [NumClasses-1:0] prescale;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      prescale[c] = shadow.cls[c].mon_prescale;
    end
    return prescale;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Derive the active copy of a shadow in one step, for the reset value only
  function automatic cfg_t derive(cfg_t shadow, reg_cells_t mon_cells, reg_cells_t spy_cells);
    cfg_t active;
    wide_cells_t total;
    active = shadow;
    active.dest_enable = active_dests(shadow.dest_enable);
    active.num_dests = count_dests(active.dest_enable);
    total = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      port_count_t ports;
      wide_cells_t max_event;
      wide_cells_t effective;
      active.cls[c].expected_enabled = shadow.cls[c].expected & shadow.port_enable;
      ports = count_ports(active.cls[c].expected_enabled);
      max_event = event_cells(shadow.cls[c].frag_max_cells, ports);
      effective =
          effective_cells(shadow.cls[c].lossless, ports, shadow.cls[c].reserved_cells, max_event);
      active.cls[c].max_event_cells = clamp_cells(max_event);
      active.cls[c].effective_reserved = clamp_cells(effective);
      total = total + effective;
    end
    active.invalid = (total > wide_cells_t'(NumCells)) || !window_in_range(shadow.id_window) ||
        monitor_invalid(prescales(shadow), shadow.dest_enable, shadow.mon_dest, mon_cells) ||
        spy_invalid(spy_cells);
    return active;
  endfunction

  // Merge written bytes into a register value
  function automatic apb_word_t merge(apb_word_t old, apb_word_t data, logic [3:0] strobe);
    apb_word_t result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  localparam cfg_t ShadowReset = reset_shadow();
  localparam cfg_t ShadowStoredReset = clear_counts(ShadowReset);
  localparam count_fields_t CountsReset = reset_counts();
  localparam cfg_t ActiveReset = derive(ShadowReset, CountsReset.mon_cells, CountsReset.spy_cells);
  localparam logic MonitorInvalidReset = monitor_invalid(
      prescales(ShadowReset), ShadowReset.dest_enable, ShadowReset.mon_dest, CountsReset.mon_cells
  );
  localparam wide_cells_t MaxEventReset = event_cells(
      frag_cells_t'(FragMaxCellsReset), port_count_t'(NumPorts)
  );

  // Shadow state
  // The count fields of the shadow are held in counts_q at their full width,
  // and their copies in shadow_q stay zero.
  cfg_t shadow_q;
  cfg_t shadow_d;
  cfg_t shadow_fit;
  count_fields_t counts_q;
  count_fields_t counts_d;
  apb_word_t old_value;
  // Only the bits of the widest field are stored
  /* verilator lint_off UNUSEDSIGNAL */
  apb_word_t merged;
  /* verilator lint_on UNUSEDSIGNAL */

  // Derivation pipeline and active copy
  port_mask_t [NumClasses-1:0] expected_next;
  frag_cells_t [NumClasses-1:0] share_next;
  port_count_t [NumClasses-1:0] ports_next_q;
  frag_cells_t [NumClasses-1:0] share_next_q;
  wide_cells_t [NumClasses-1:0] max_event_q;
  logic [NumClasses-1:0] ports_expected_q;
  logic window_invalid_q;
  logic monitor_invalid_q;
  logic monitor_invalid_next;
  logic spy_invalid_q;
  logic load_invalid;
  wide_cells_t [NumClasses-1:0] class_reserved;
  wide_cells_t total_reserved;
  cfg_t cfg_q;

  // Fit the count fields to the build for the rest of the block
  always_comb begin
    shadow_fit                = shadow_q;
    shadow_fit.xoff_cells     = fit_cells(counts_q.xoff_cells);
    shadow_fit.xon_cells      = fit_cells(counts_q.xon_cells);
    shadow_fit.headroom_cells = fit_cells(counts_q.headroom_cells);
    shadow_fit.handles_xoff   = fit_handles(counts_q.handles_xoff);
    shadow_fit.handles_xon    = fit_handles(counts_q.handles_xon);
    shadow_fit.cam_xoff       = fit_cam(counts_q.cam_xoff);
    shadow_fit.mon_cells      = fit_cells(counts_q.mon_cells);
    shadow_fit.spy_cells      = fit_cells(counts_q.spy_cells);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      shadow_fit.cls[c].reserved_cells = fit_cells(counts_q.reserved_cells[c]);
    end
  end

  // Lay out the register words
  always_comb begin
    global_word_o = '0;
    global_word_o[RegPortEnable[5:2]][NumPorts-1:0] = shadow_q.port_enable;
    global_word_o[RegMode[5:2]][0] = shadow_q.mode;
    global_word_o[RegDestEnable[5:2]][NumDests-1:0] = shadow_q.dest_enable;
    global_word_o[RegOrphanWait[5:2]][15:0] = shadow_q.orphan_wait;
    global_word_o[RegBcidMax[5:2]][BcidW-1:0] = shadow_q.bcid_max;
    global_word_o[RegXoffCells[5:2]][RegCellsW-1:0] = counts_q.xoff_cells;
    global_word_o[RegXonCells[5:2]][RegCellsW-1:0] = counts_q.xon_cells;
    global_word_o[RegHeadroomCells[5:2]][RegCellsW-1:0] = counts_q.headroom_cells;
    global_word_o[RegBusyMinTime[5:2]][15:0] = shadow_q.busy_min_time;
    global_word_o[RegHandlesXoff[5:2]][RegHandlesW-1:0] = counts_q.handles_xoff;
    global_word_o[RegHandlesXon[5:2]][RegHandlesW-1:0] = counts_q.handles_xon;
    global_word_o[RegCamXoff[5:2]][RegCamW-1:0] = counts_q.cam_xoff;
    global_word_o[RegIdWindow[5:2]][IdWindowW-1:0] = shadow_q.id_window;
    global_word_o[RegMonDest[5:2]][DestW-1:0] = shadow_q.mon_dest;
    global_word_o[RegMonCells[5:2]][RegCellsW-1:0] = counts_q.mon_cells;
    global_word_o[RegMonQuantum[5:2]][15:0] = shadow_q.mon_quantum;
    global_word_o[RegSpyCells[6:2]][RegCellsW-1:0] = counts_q.spy_cells;

    class_word_o = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_word_o[c][ClassCtrl[4:2]][0] = shadow_q.cls[c].lossless;
      class_word_o[c][ClassCtrl[4:2]][1] = shadow_q.cls[c].id_ordered;
      class_word_o[c][ClassCtrl[4:2]][3:2] = shadow_q.cls[c].policy;
      class_word_o[c][ClassCtrl[4:2]][4] = shadow_q.cls[c].forward_partial;
      class_word_o[c][ClassCtrl[4:2]][10:8] = shadow_q.cls[c].alpha_log2;
      class_word_o[c][ClassExpected[4:2]][NumPorts-1:0] = shadow_q.cls[c].expected;
      class_word_o[c][ClassTimeout[4:2]][TimeoutW-1:0] = shadow_q.cls[c].timeout;
      class_word_o[c][ClassFragMaxCells[4:2]][FragCellsW-1:0] = shadow_q.cls[c].frag_max_cells;
      class_word_o[c][ClassReservedCells[4:2]][RegCellsW-1:0] = counts_q.reserved_cells[c];
      class_word_o[c][ClassQuantum[4:2]][15:0] = shadow_q.cls[c].quantum;
      class_word_o[c][ClassMonPrescale[4:2]][PrescaleW-1:0] = shadow_q.cls[c].mon_prescale;
    end
  end

  // Merge the written bytes into the stored word
  always_comb begin
    class_t cls;
    cls = class_t'(write_addr_i[6:5]);
    if (write_addr_i[11:8] == RegionGlobalCfg) begin
      old_value = global_word_o[write_addr_i[6:2]];
    end else begin
      old_value = class_word_o[cls][write_addr_i[4:2]];
    end
  end

  assign merged = merge(old_value, pwdata_i, pstrb_i);

  // Apply an accepted write to the shadow
  always_comb begin
    class_t cls;
    shadow_d = shadow_q;
    counts_d = counts_q;
    cls = class_t'(write_addr_i[6:5]);
    if (write_i) begin
      if (write_addr_i[11:8] == RegionGlobalCfg) begin
        case (write_addr_i)
          RegPortEnable: shadow_d.port_enable = merged[NumPorts-1:0];
          RegMode: shadow_d.mode = build_mode_e'(merged[0]);
          RegDestEnable: shadow_d.dest_enable = merged[NumDests-1:0];
          RegOrphanWait: shadow_d.orphan_wait = merged[15:0];
          RegBcidMax: shadow_d.bcid_max = merged[BcidW-1:0];
          RegXoffCells: counts_d.xoff_cells = merged[RegCellsW-1:0];
          RegXonCells: counts_d.xon_cells = merged[RegCellsW-1:0];
          RegHeadroomCells: counts_d.headroom_cells = merged[RegCellsW-1:0];
          RegBusyMinTime: shadow_d.busy_min_time = merged[15:0];
          RegHandlesXoff: counts_d.handles_xoff = merged[RegHandlesW-1:0];
          RegHandlesXon: counts_d.handles_xon = merged[RegHandlesW-1:0];
          RegCamXoff: counts_d.cam_xoff = merged[RegCamW-1:0];
          RegIdWindow: shadow_d.id_window = merged[IdWindowW-1:0];
          RegMonDest: shadow_d.mon_dest = merged[DestW-1:0];
          RegMonCells: counts_d.mon_cells = merged[RegCellsW-1:0];
          RegMonQuantum: shadow_d.mon_quantum = merged[15:0];
          RegSpyCells: counts_d.spy_cells = merged[RegCellsW-1:0];
          default: ;
        endcase
      end else begin
        case (12'(write_addr_i[4:0]))
          ClassCtrl: begin
            shadow_d.cls[cls].lossless        = merged[0];
            shadow_d.cls[cls].id_ordered      = merged[1];
            shadow_d.cls[cls].policy          = dest_policy_e'(merged[3:2]);
            shadow_d.cls[cls].forward_partial = merged[4];
            shadow_d.cls[cls].alpha_log2      = merged[10:8];
          end
          ClassExpected: shadow_d.cls[cls].expected = merged[NumPorts-1:0];
          ClassTimeout: shadow_d.cls[cls].timeout = merged[TimeoutW-1:0];
          ClassFragMaxCells: shadow_d.cls[cls].frag_max_cells = merged[FragCellsW-1:0];
          ClassReservedCells: counts_d.reserved_cells[cls] = merged[RegCellsW-1:0];
          ClassQuantum: shadow_d.cls[cls].quantum = merged[15:0];
          ClassMonPrescale: shadow_d.cls[cls].mon_prescale = merged[PrescaleW-1:0];
          default: ;
        endcase
      end
    end
    shadow_d = clear_counts(shadow_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ShadowStoredReset;
      counts_q <= CountsReset;
    end else begin
      shadow_q <= shadow_d;
      counts_q <= counts_d;
    end
  end

  // Take the expected ports and the share that a write offered in the setup
  // phase would leave, since the shadow cannot change before its access
  always_comb begin
    port_mask_t port_enable_next;
    // Only the field bits of each merged word are read
    /* verilator lint_off UNUSEDSIGNAL */
    apb_word_t  port_enable_word;
    apb_word_t  expected_word;
    apb_word_t  share_word;
    /* verilator lint_on UNUSEDSIGNAL */
    port_enable_word = merge(ApbDataW'(shadow_q.port_enable), pwdata_i, pstrb_i);
    port_enable_next = (paddr_i == RegPortEnable) ? port_enable_word[NumPorts-1:0] :
        shadow_q.port_enable;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic [ApbAddrW-1:0] base;
      port_mask_t expected;
      base = RegClassBase + ApbAddrW'(c * ClassStride);
      expected_word = merge(ApbDataW'(shadow_q.cls[c].expected), pwdata_i, pstrb_i);
      share_word = merge(ApbDataW'(shadow_q.cls[c].frag_max_cells), pwdata_i, pstrb_i);
      expected = (paddr_i == base + ClassExpected) ? expected_word[NumPorts-1:0] :
          shadow_q.cls[c].expected;
      share_next[c] = (paddr_i == base + ClassFragMaxCells) ? share_word[FragCellsW-1:0] :
          shadow_q.cls[c].frag_max_cells;
      expected_next[c] = expected & port_enable_next;
    end
  end

  // Count the ports in the setup phase and take the product in the access
  // phase, so the event sizes match the shadow in the cycle after a write and
  // a load needs no wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ports_next_q     <= {NumClasses{port_count_t'(NumPorts)}};
      share_next_q     <= {NumClasses{frag_cells_t'(FragMaxCellsReset)}};
      max_event_q      <= {NumClasses{MaxEventReset}};
      ports_expected_q <= '1;
    end else begin
      if (setup_write_i) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          ports_next_q[c] <= count_ports(expected_next[c]);
        end
        share_next_q <= share_next;
      end
      if (write_i) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          max_event_q[c]      <= event_cells(share_next_q[c], ports_next_q[c]);
          ports_expected_q[c] <= ports_next_q[c] != '0;
        end
      end
    end
  end

  // Check the window range, the monitoring settings and the spy's cap as the
  // shadow is written, so a load needs no wait
  assign monitor_invalid_next = monitor_invalid(
      prescales(shadow_d), shadow_d.dest_enable, shadow_d.mon_dest, counts_d.mon_cells
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_invalid_q  <= !window_in_range(ShadowReset.id_window);
      monitor_invalid_q <= MonitorInvalidReset;
      spy_invalid_q     <= spy_invalid(CountsReset.spy_cells);
    end else begin
      window_invalid_q  <= !window_in_range(shadow_d.id_window);
      monitor_invalid_q <= monitor_invalid_next;
      spy_invalid_q     <= spy_invalid(counts_d.spy_cells);
    end
  end

  // Size the reservations and check that they fit
  always_comb begin
    total_reserved = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_reserved[c] = wide_cells_t'(counts_q.reserved_cells[c]);
      if (shadow_q.cls[c].lossless && ports_expected_q[c] &&
          (max_event_q[c] > class_reserved[c])) begin
        class_reserved[c] = max_event_q[c];
      end
      total_reserved = total_reserved + class_reserved[c];
    end
  end

  // Load the active copy in every drained cycle
  assign load_invalid = (total_reserved > wide_cells_t'(NumCells)) || window_invalid_q ||
      monitor_invalid_q || spy_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= ActiveReset;
    end else if (load_i) begin
      cfg_q             <= shadow_fit;
      cfg_q.dest_enable <= active_dests(shadow_q.dest_enable);
      cfg_q.num_dests   <= count_dests(active_dests(shadow_q.dest_enable));
      cfg_q.invalid     <= load_invalid;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        cfg_q.cls[c].expected_enabled   <= shadow_q.cls[c].expected & shadow_q.port_enable;
        cfg_q.cls[c].max_event_cells    <= clamp_cells(max_event_q[c]);
        cfg_q.cls[c].effective_reserved <= clamp_cells(class_reserved[c]);
      end
    end
  end

  assign cfg_o = cfg_q;

`ifndef SYNTHESIS
  // Event sizes taken straight from the shadow
  wide_cells_t [NumClasses-1:0] max_event_shadow;
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      max_event_shadow[c] = event_cells(shadow_q.cls[c].frag_max_cells, count_ports(
                                        shadow_q.cls[c].expected & shadow_q.port_enable));
    end
  end
`endif

  // Check the shadow and the active copy
  `EVB_ASSERT(ShadowOnlyWritten, !$past(write_i) |-> shadow_q == $past(shadow_q)
                                 && counts_q == $past(counts_q))
  `EVB_ASSERT(ActiveChangesOnlyLoaded, (cfg_q != $past(cfg_q)) |-> $past(load_i))
  `EVB_ASSERT(EventSizesFollowShadow, max_event_q == max_event_shadow)
  `EVB_ASSERT(WindowCheckFollowsShadow, window_invalid_q == !window_in_range(shadow_q.id_window))
  `EVB_ASSERT(MonitorCheckFollowsShadow, monitor_invalid_q == monitor_invalid(
              prescales(shadow_q), shadow_q.dest_enable, shadow_q.mon_dest, counts_q.mon_cells))
  `EVB_ASSERT(SpyCheckFollowsShadow, spy_invalid_q == spy_invalid(counts_q.spy_cells))
  `EVB_ASSERT(ActiveDestinationSet, cfg_q.dest_enable != '0 && cfg_q.num_dests != '0)
  `EVB_ASSERT_INIT(CountFieldsCoverBuild,
                   RegCellsW >= CellCountW && RegHandlesW >= HandleCountW && RegCamW >= CamCountW)

endmodule
