// Brandenburg-EVB shared definitions

// Not every build or unit uses every constant of the package.
/* verilator lint_off UNUSEDPARAM */
package evb_pkg;

  // Build sizes
`ifdef EVB_BUILD_FORMAL
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumCells = 32;
  localparam int unsigned NumHandles = 8;
  localparam int unsigned NumSets = 2;
  localparam int unsigned NumCamEntries = 2;
  localparam int unsigned NumSideEntries = 2;
`elsif EVB_BUILD_REDUCED
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumCells = 1024;
  localparam int unsigned NumHandles = 64;
  localparam int unsigned NumSets = 16;
  localparam int unsigned NumCamEntries = 8;
  localparam int unsigned NumSideEntries = 8;
`else
  localparam int unsigned NumPorts = 16;
  localparam int unsigned NumCells = 32768;
  localparam int unsigned NumHandles = 512;
  localparam int unsigned NumSets = 128;
  localparam int unsigned NumCamEntries = 8;
  localparam int unsigned NumSideEntries = 8;
`endif

  // Fixed structure
  localparam int unsigned NumBanks = 8;
  localparam int unsigned NumWays = 4;
  localparam int unsigned NumDests = 4;
  localparam int unsigned NumClasses = 4;
  localparam int unsigned NumChains = 4;
  localparam int unsigned NumReadSlots = 2;
  localparam int unsigned NumWriteSlots = 2;
  localparam int unsigned NumWalkerFrees = 2;
  localparam int unsigned NumFreeSlots = NumReadSlots + NumWalkerFrees;
  localparam int unsigned NumCommitSlots = 2;
  localparam int unsigned NumErrorSlots = 2;
  localparam int unsigned TrigFifoDepth = 4;
  localparam int unsigned ErrorQueueDepth = 64;
  localparam int unsigned CellsPerBank = NumCells / NumBanks;
  localparam int unsigned NumDescriptors = NumHandles * NumPorts;
  localparam int unsigned RamReadLatency = 2;
  localparam int unsigned LinkReadLatency = 3;

  // Widths
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned PortCountW = $clog2(NumPorts + 1);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = $clog2(CellsPerBank);
  localparam int unsigned CellW = BankW + RowW;
  localparam int unsigned CellCountW = $clog2(NumCells + 1);
  localparam int unsigned HandleW = $clog2(NumHandles);
  localparam int unsigned HandleCountW = $clog2(NumHandles + 1);
  localparam int unsigned SetW = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned CamW = (NumCamEntries > 1) ? $clog2(NumCamEntries) : 1;
  localparam int unsigned CamCountW = $clog2(NumCamEntries + 1);
  localparam int unsigned SideCountW = $clog2(NumSideEntries + 1);
  localparam int unsigned EventIdW = 32;
  localparam int unsigned BcidW = 12;
  localparam int unsigned ClassW = $clog2(NumClasses);
  localparam int unsigned DestW = $clog2(NumDests);
  localparam int unsigned WordW = 32;
  localparam int unsigned CellBytes = 64;
  localparam int unsigned CellWords = CellBytes / 4;
  localparam int unsigned CellDataW = CellBytes * 8;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatW = BeatBytes * 8;
  localparam int unsigned BeatWords = BeatBytes / 4;
  localparam int unsigned MaxPayloadWords = 4096;
  localparam int unsigned LenW = $clog2(MaxPayloadWords + 1);
  localparam int unsigned MaxFragCells = MaxPayloadWords / CellWords;
  localparam int unsigned FragCellsW = $clog2(MaxFragCells + 1);
  localparam int unsigned TimeW = 27;
  localparam int unsigned TimeoutW = TimeW - 1;
  localparam int unsigned WakeCountW = 16;
  localparam int unsigned EventBytesW = 20;
  localparam int unsigned StatW = 32;
  localparam int unsigned IdWindowW = 31;
  localparam int unsigned TrigW = 64;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ErrorRecordWords = 4;
  localparam int unsigned MonQueueDepth = (NumHandles >= 512) ? 16 :
      ((NumHandles / 32 > 2) ? NumHandles / 32 : 2);
  localparam int unsigned PrescaleW = 16;
  localparam int unsigned SpyWordW = 12;
  localparam int unsigned SpySelectW = 4;
  localparam int unsigned SpyWaitLimit = 1024;
  localparam int unsigned SpyGuardCycles = 4;

  // Basic types
  typedef logic [PortW-1:0] port_t;
  typedef logic [NumPorts-1:0] port_mask_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [NumBanks-1:0] bank_mask_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [RowW:0] bank_count_t;
  typedef logic [CellCountW-1:0] cell_count_t;
  typedef logic [HandleW-1:0] handle_t;
  typedef logic [HandleCountW-1:0] handle_count_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [CamCountW-1:0] cam_count_t;
  typedef logic [SideCountW-1:0] side_count_t;
  typedef logic [EventIdW-1:0] event_id_t;
  typedef logic [BcidW-1:0] bcid_t;
  typedef logic [ClassW-1:0] class_t;
  typedef logic [DestW-1:0] dest_t;
  typedef logic [NumDests-1:0] dest_mask_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [CellDataW-1:0] cell_data_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [BeatBytes-1:0] beat_keep_t;
  typedef logic [LenW-1:0] length_t;
  typedef logic [FragCellsW-1:0] frag_cells_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [TimeoutW-1:0] timeout_t;
  typedef logic [WakeCountW-1:0] wake_count_t;
  typedef logic [EventBytesW-1:0] event_bytes_t;
  typedef logic [StatW-1:0] stat_t;
  typedef logic [IdWindowW-1:0] id_window_t;

  // Cell address; the bank sits in the low bits
  typedef struct packed {
    row_t  row;
    bank_t bank;
  } cell_addr_t;

  // Fragment format
  localparam logic [15:0] FragMarker = 16'hEB1D;

  typedef struct packed {
    logic [15:0] marker;
    logic [7:0]  check;
    logic [5:0]  reserved;
    class_t      cls;
  } frag_word0_t;

  typedef struct packed {
    logic [2:0] reserved_high;
    length_t    length;
    logic [3:0] reserved_low;
    bcid_t      bcid;
  } frag_word2_t;

  // Trigger accept word
  typedef struct packed {
    logic [14:0] reserved;
    logic        hint_valid;
    dest_t       hint;
    class_t      cls;
    bcid_t       bcid;
    event_id_t   event_id;
  } trig_word_t;

  // Output framing
  localparam logic [15:0] EventMarker = 16'hEBE5;
  localparam logic [15:0] FragHeaderMarker = 16'hEBF4;
  localparam logic [15:0] TrailerMarker = 16'hEBEE;
  localparam logic [7:0] FormatVersion = 8'h01;

  typedef struct packed {
    logic crc_error;
    logic length_error;
    logic bcid_range;
    logic bcid_mismatch;
    logic truncated;
  } frag_flags_t;

  typedef struct packed {
    logic partial;
    logic truncated;
    logic bcid_mismatch;
    logic fragment_error;
    logic data_error;
  } event_status_t;

  // Building configuration enums
  typedef enum logic {
    ModeTrigger = 1'b0,
    ModeData    = 1'b1
  } build_mode_e;

  typedef enum logic [1:0] {
    PolicyHint        = 2'd0,
    PolicyModulo      = 2'd1,
    PolicyLeastLoaded = 2'd2
  } dest_policy_e;

  // ID lane dispositions
  typedef enum logic [1:0] {
    DispAccept = 2'd0,
    DispDrop   = 2'd1,
    DispRetry  = 2'd2
  } disp_e;

  typedef enum logic [2:0] {
    DropNone      = 3'd0,
    DropLate      = 3'd1,
    DropOrphan    = 3'd2,
    DropDuplicate = 3'd3,
    DropRefused   = 3'd4,
    DropDisabled  = 3'd5,
    DropOutOfWindow = 3'd6
  } drop_reason_e;

  typedef enum logic [1:0] {
    CloseCompleted = 2'd0,
    CloseTimedOut  = 2'd1,
    CloseDropped   = 2'd2
  } close_reason_e;

  // Error record types
  typedef enum logic [3:0] {
    ErrNone             = 4'd0,
    ErrTimeoutDiscarded = 4'd1,
    ErrTimeoutForwarded = 4'd2,
    ErrTruncated        = 4'd3,
    ErrOrphan           = 4'd4,
    ErrAcceptRejected   = 4'd5,
    ErrOutOfWindow      = 4'd6
  } error_type_e;

  // BUSY causes
  typedef enum logic [2:0] {
    BusyBufferSpace   = 3'd0,
    BusyHandlesLow    = 3'd1,
    BusyTablePressure = 3'd2,
    BusyTrigFifoFull  = 3'd3,
    BusyErrorQueue    = 3'd4,
    BusyForce         = 3'd5
  } busy_cause_e;

  localparam int unsigned NumBusyCauses = 6;
  typedef logic [NumBusyCauses-1:0] busy_mask_t;

  // Ingress to ID lane
  typedef struct packed {
    port_t     port;
    event_id_t event_id;
    class_t    cls;
    bcid_t     bcid;
    length_t   length;
    logic      wait_expired;
  } hdr_req_t;

  // ID lane to ingress
  typedef struct packed {
    port_t        port;
    disp_e        disp;
    drop_reason_e reason;
    handle_t      handle;
    class_t       cls;
    frag_cells_t  grant;
    logic         truncated;
    logic         bcid_mismatch;
    logic         wake_on_accept;
    wake_count_t  wake_count;
  } hdr_rsp_t;

  // Fragment close, one per port
  typedef struct packed {
    handle_t     handle;
    class_t      cls;
    frag_cells_t unused_grant;
    logic        fragment_error;
  } frag_close_t;

  // Cell chain link write
  typedef struct packed {
    cell_addr_t addr;
    cell_addr_t next;
  } link_write_t;

  // Link read result
  typedef struct packed {
    cell_addr_t next;
    logic       corrected;
    logic       uncorrectable;
  } link_read_t;

  // Fragment descriptor
  typedef struct packed {
    cell_addr_t [NumChains-1:0] head;
    frag_cells_t                cells;
    length_t                    stored_words;
    length_t                    length;
    bcid_t                      bcid;
    frag_flags_t                flags;
  } desc_t;

  // Egress cell read; a kept cell is read without being freed
  typedef struct packed {
    cell_addr_t addr;
    logic       chain_end;
    logic       keep;
    class_t     cls;
  } cell_read_t;

  // Link of a read cell, returned a cycle ahead of its data
  typedef struct packed {
    cell_addr_t next;
    logic       link_error;
  } cell_link_t;

  typedef struct packed {
    cell_data_t data;
    logic       data_error;
    logic       link_error;
  } cell_return_t;

  // Cell free; a held cell is covered by a holder's charge, not by its class
  typedef struct packed {
    cell_addr_t addr;
    logic       held;
    class_t     cls;
  } cell_free_t;

  // Class credit for a fragment read with the keep bit
  typedef struct packed {
    class_t      cls;
    frag_cells_t cells;
  } class_credit_t;

  // Walker job; a held job is a release walk, which frees the cells of a held event
  typedef struct packed {
    handle_t    handle;
    port_mask_t ports;
    class_t     cls;
    logic       held;
  } walk_job_t;

  // Walker completion, with the cells a release walk could not reach
  typedef struct packed {
    handle_t     handle;
    logic        held;
    cell_count_t unreached;
  } walk_done_t;

  // Event open, to the close commit and the scheduler
  typedef struct packed {
    handle_t   handle;
    event_id_t event_id;
    class_t    cls;
    bcid_t     bcid;
    dest_t     hint;
    logic      hint_valid;
    logic      out_of_order;
  } open_rec_t;

  // Close commit decision
  typedef struct packed {
    handle_t handle;
    logic    timed_out;
  } commit_t;

  // Closed event, to the scheduler
  typedef struct packed {
    handle_t       handle;
    close_reason_e reason;
    logic          discard;
    port_mask_t    received;
    port_mask_t    expected;
    event_status_t status;
  } close_rec_t;

  // Event dispatched to an egress. A copy goes to the monitoring destination
  // and keeps the destination of its primary in the header.
  typedef struct packed {
    handle_t       handle;
    event_id_t     event_id;
    class_t        cls;
    dest_t         dest;
    bcid_t         bcid;
    port_mask_t    received;
    port_mask_t    expected;
    event_status_t status;
    logic          copy;
    logic          monitored;
    logic          keep;
  } event_rec_t;

  typedef struct packed {
    handle_t      handle;
    class_t       cls;
    logic         copy;
    event_bytes_t bytes;
  } egress_done_t;

  // Error record as produced; the timestamp is added when queued
  typedef struct packed {
    error_type_e kind;
    class_t      cls;
    port_t       port;
    port_mask_t  missing;
    port_mask_t  received;
    event_id_t   event_id;
    bcid_t       bcid;
  } error_rec_t;

  // Statistics events
  typedef struct packed {
    logic   accepted;
    logic   dropped;
    logic   flagged;
    logic   framing_error;
    logic   truncated;
    logic   duplicate;
    class_t cls;
  } ingress_stat_t;

  typedef struct packed {
    logic                        opened;
    class_t                      opened_cls;
    logic                        late;
    logic                        orphan;
    logic                        duplicate;
    logic                        refused;
    logic                        out_of_order_open;
    logic                        out_of_order_full;
    logic                        out_of_window;
    class_t                      header_cls;
    logic                        accept_received;
    logic                        accept_rejected;
    class_t                      accept_cls;
    logic [NumCommitSlots-1:0]   timed_out;
    class_t [NumCommitSlots-1:0] timed_out_cls;
  } table_stat_t;

  // One flag per read slot for data words, then one per slot for link words
  localparam int unsigned NumEccFlags = 2 * NumReadSlots;

  typedef struct packed {
    logic [NumEccFlags-1:0] corrected;
    logic [NumEccFlags-1:0] uncorrectable;
  } ecc_stat_t;

  typedef struct packed {
    logic   sent;
    logic   copy;
    class_t cls;
    logic   data_error;
  } egress_stat_t;

  // Monitoring choices at the close commit
  typedef struct packed {
    logic [NumCommitSlots-1:0]   copied;
    logic [NumCommitSlots-1:0]   skip_queue;
    logic [NumCommitSlots-1:0]   skip_charge;
    class_t [NumCommitSlots-1:0] cls;
  } mon_stat_t;

  // Spy arming; the match compares the ID, or the class or destination in the low bits
  typedef enum logic [1:0] {
    SpyMatchId    = 2'd0,
    SpyMatchClass = 2'd1,
    SpyMatchDest  = 2'd2,
    SpyMatchNone  = 2'd3
  } spy_mode_e;

  // Spy control from the registers; arm, disarm and unfreeze are one-cycle pulses
  typedef struct packed {
    logic      arm;
    logic      disarm;
    logic      unfreeze;
    spy_mode_e mode;
    event_id_t match;
  } spy_ctrl_t;

  // Spy register reads
  typedef enum logic [1:0] {
    SpyOpLength = 2'd0,
    SpyOpInfo   = 2'd1,
    SpyOpData   = 2'd2
  } spy_op_e;

  typedef struct packed {
    spy_op_e               op;
    logic [SpySelectW-1:0] port;
    logic [SpyWordW-1:0]   word;
  } spy_req_t;

  typedef struct packed {
    word_t data;
    logic  error;
  } spy_rsp_t;

  // Sticky results of the spy's reads since the last freeze
  typedef struct packed {
    logic timeout;
    logic link_error;
    logic data_error;
  } spy_flags_t;

  // Configuration of one class
  typedef struct packed {
    logic         lossless;
    logic         id_ordered;
    dest_policy_e policy;
    logic         forward_partial;
    logic [2:0]   alpha_log2;
    port_mask_t   expected;
    timeout_t     timeout;
    frag_cells_t  frag_max_cells;
    cell_count_t  reserved_cells;
    logic [15:0]  quantum;
    logic [PrescaleW-1:0] mon_prescale;
    // Derived at load
    port_mask_t   expected_enabled;
    cell_count_t  max_event_cells;
    cell_count_t  effective_reserved;
  } class_cfg_t;

  // Active configuration
  typedef struct packed {
    port_mask_t                  port_enable;
    build_mode_e                 mode;
    dest_mask_t                  dest_enable;
    logic [15:0]                 orphan_wait;
    bcid_t                       bcid_max;
    cell_count_t                 xoff_cells;
    cell_count_t                 xon_cells;
    cell_count_t                 headroom_cells;
    logic [15:0]                 busy_min_time;
    handle_count_t               handles_xoff;
    handle_count_t               handles_xon;
    cam_count_t                  cam_xoff;
    id_window_t                  id_window;
    dest_t                       mon_dest;
    cell_count_t                 mon_cells;
    logic [15:0]                 mon_quantum;
    cell_count_t                 spy_cells;
    class_cfg_t [NumClasses-1:0] cls;
    // Derived at load
    logic [2:0]                  num_dests;
    logic                        invalid;
  } cfg_t;

  // Register map, byte offsets
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegBusyStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegFreeCells = 12'h018;
  localparam logic [ApbAddrW-1:0] RegFreeHandles = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegCamUsed = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrPop = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrHead = 12'h030;
  localparam logic [ApbAddrW-1:0] RegMonCharged = 12'h040;
  localparam logic [ApbAddrW-1:0] RegSpyCtrl = 12'h080;
  localparam logic [ApbAddrW-1:0] RegSpyMatch = 12'h084;
  localparam logic [ApbAddrW-1:0] RegSpyStatus = 12'h088;
  localparam logic [ApbAddrW-1:0] RegSpyCharged = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegSpyEventId = 12'h090;
  localparam logic [ApbAddrW-1:0] RegSpyEventInfo = 12'h094;
  localparam logic [ApbAddrW-1:0] RegSpyPorts = 12'h098;
  localparam logic [ApbAddrW-1:0] RegSpySelect = 12'h09C;
  localparam logic [ApbAddrW-1:0] RegSpyFragLen = 12'h0A0;
  localparam logic [ApbAddrW-1:0] RegSpyFragInfo = 12'h0A4;
  localparam logic [ApbAddrW-1:0] RegSpyWord = 12'h0A8;
  localparam logic [ApbAddrW-1:0] RegSpyData = 12'h0AC;
  localparam logic [ApbAddrW-1:0] RegPortEnable = 12'h100;
  localparam logic [ApbAddrW-1:0] RegMode = 12'h104;
  localparam logic [ApbAddrW-1:0] RegDestEnable = 12'h108;
  localparam logic [ApbAddrW-1:0] RegOrphanWait = 12'h10C;
  localparam logic [ApbAddrW-1:0] RegBcidMax = 12'h110;
  localparam logic [ApbAddrW-1:0] RegXoffCells = 12'h114;
  localparam logic [ApbAddrW-1:0] RegXonCells = 12'h118;
  localparam logic [ApbAddrW-1:0] RegHeadroomCells = 12'h11C;
  localparam logic [ApbAddrW-1:0] RegBusyMinTime = 12'h120;
  localparam logic [ApbAddrW-1:0] RegHandlesXoff = 12'h124;
  localparam logic [ApbAddrW-1:0] RegHandlesXon = 12'h128;
  localparam logic [ApbAddrW-1:0] RegCamXoff = 12'h12C;
  localparam logic [ApbAddrW-1:0] RegIdWindow = 12'h130;
  localparam logic [ApbAddrW-1:0] RegMonDest = 12'h134;
  localparam logic [ApbAddrW-1:0] RegMonCells = 12'h138;
  localparam logic [ApbAddrW-1:0] RegMonQuantum = 12'h13C;
  localparam logic [ApbAddrW-1:0] RegSpyCells = 12'h140;
  localparam logic [ApbAddrW-1:0] RegClassBase = 12'h200;
  localparam int unsigned ClassStride = 'h20;
  localparam logic [ApbAddrW-1:0] ClassCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] ClassExpected = 12'h004;
  localparam logic [ApbAddrW-1:0] ClassTimeout = 12'h008;
  localparam logic [ApbAddrW-1:0] ClassFragMaxCells = 12'h00C;
  localparam logic [ApbAddrW-1:0] ClassReservedCells = 12'h010;
  localparam logic [ApbAddrW-1:0] ClassQuantum = 12'h014;
  localparam logic [ApbAddrW-1:0] ClassMonPrescale = 12'h018;
  localparam logic [ApbAddrW-1:0] RegPortStatBase = 12'h400;
  localparam int unsigned PortStatStride = 'h10;
  localparam logic [ApbAddrW-1:0] RegClassStatBase = 12'h500;
  localparam int unsigned ClassStatStride = 'h20;
  localparam logic [ApbAddrW-1:0] RegGlobalStatBase = 12'h580;
  localparam logic [ApbAddrW-1:0] RegMonStatBase = 12'h5C0;
  localparam int unsigned MonStatStride = 'h10;
  localparam logic [ApbAddrW-1:0] RegBusyTimeBase = 12'h600;

  localparam logic [31:0] BlockId = 32'hEB0C_0001;

  // CTRL bits
  localparam int unsigned CtrlRunStart = 0;
  localparam int unsigned CtrlBusyForce = 1;
  localparam int unsigned CtrlStatsClear = 2;

  // SPY_CTRL bits
  localparam int unsigned SpyCtrlArm = 0;
  localparam int unsigned SpyCtrlDisarm = 1;
  localparam int unsigned SpyCtrlRelease = 2;
  localparam int unsigned SpyCtrlModeLow = 4;

  // SPY_STATUS bits
  localparam int unsigned SpyStatusArmed = 0;
  localparam int unsigned SpyStatusFrozen = 1;
  localparam int unsigned SpyStatusDataError = 2;
  localparam int unsigned SpyStatusLinkError = 3;
  localparam int unsigned SpyStatusTimeout = 4;

  // STATUS bits
  localparam int unsigned StatusDrained = 0;
  localparam int unsigned StatusCfgInvalid = 1;
  localparam int unsigned StatusBusy = 2;

  // Interrupt causes
  localparam int unsigned NumIrqCauses = 8;
  localparam int unsigned IrqCfgReject = 0;
  localparam int unsigned IrqEccUncorrectable = 1;
  localparam int unsigned IrqDoubleFree = 2;
  localparam int unsigned IrqLeak = 3;
  localparam int unsigned IrqErrRecord = 4;
  localparam int unsigned IrqErrRecordLost = 5;
  localparam int unsigned IrqEccCorrected = 6;
  localparam int unsigned IrqSpyFrozen = 7;

  // Reset values of the shadowed registers
  localparam int unsigned FragMaxCellsReset =
      (NumCells / (NumPorts * 8) < MaxFragCells) ? NumCells / (NumPorts * 8) : MaxFragCells;
  localparam int unsigned TimeoutReset = 60_000;
  localparam int unsigned OrphanWaitReset = 1024;
  localparam int unsigned BcidMaxReset = 3563;
  localparam int unsigned XoffCellsReset = NumCells / 8;
  localparam int unsigned XonCellsReset = NumCells / 4;
  localparam int unsigned HeadroomCellsReset = NumCells / 8;
  localparam int unsigned BusyMinTimeReset = 64;
  localparam int unsigned HandlesXoffReset = NumHandles / 8;
  localparam int unsigned HandlesXonReset = NumHandles / 4;
  localparam int unsigned CamXoffReset = NumCamEntries - 1;
  localparam int unsigned QuantumReset = 16384;
  localparam int unsigned IdWindowReset = 1 << 16;
  localparam int unsigned IdWindowMax = 1 << 29;
  localparam int unsigned MonCellsReset = NumCells / 8;
  localparam int unsigned MonQuantumReset = 16384;
  localparam int unsigned SpyCellsReset = NumCells / 8;

  // Serial-number compare on event IDs: a is newer than b
  function automatic logic id_newer(event_id_t a, event_id_t b);
    event_id_t diff;
    diff = a - b;
    return (diff != '0) && !diff[EventIdW-1];
  endfunction

  // Serial-number compare on cycle times: a has reached b
  function automatic logic time_reached(time_t now, time_t deadline);
    time_t diff;
    diff = now - deadline;
    return !diff[TimeW-1];
  endfunction

  // Set index of an event ID
  // Only the low bits pick the set, so any 128 consecutive IDs use 128 sets.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t id_set(event_id_t id);
    return id[SetW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
