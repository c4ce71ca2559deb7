// Ingress port definitions

// Each module of the port uses only some of these constants.
/* verilator lint_off UNUSEDPARAM */
package evb_ingress_pkg;

  import evb_pkg::*;

  // Packing and write depth
  localparam int unsigned NumSlots = 2;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned OffsetW = $clog2(CellWords);
  localparam int unsigned MaxOutstanding = 2;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned LinkQueueDepth = MaxOutstanding;
  localparam int unsigned InputDepth = 2;
  localparam int unsigned RetryTimeW = 16;

  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [CellWords-1:0] word_mask_t;
  typedef logic [OutstandingW-1:0] outstanding_t;
  typedef logic [RetryTimeW-1:0] retry_time_t;

  // Position of the fragment being parsed
  typedef enum logic [2:0] {
    FrontIdle    = 3'd0,
    FrontWord1   = 3'd1,
    FrontWord2   = 3'd2,
    FrontBody    = 3'd3,
    FrontDiscard = 3'd4,
    FrontDrain   = 3'd5,
    FrontEnded   = 3'd6
  } front_state_e;

  // Position of the next word offered at the port
  typedef enum logic [2:0] {
    PortWord0   = 3'd0,
    PortWord1   = 3'd1,
    PortWord2   = 3'd2,
    PortPayload = 3'd3,
    PortTrailer = 3'd4,
    PortOverrun = 3'd5
  } port_state_e;

  // Header lookup of the fragment being parsed
  typedef enum logic [2:0] {
    LookupIdle  = 3'd0,
    LookupSend  = 3'd1,
    LookupWait  = 3'd2,
    LookupRetry = 3'd3,
    LookupDone  = 3'd4
  } lookup_state_e;

  // Fragment being parsed and looked up
  typedef struct packed {
    front_state_e  state;
    lookup_state_e lookup;
    logic          word0_bad;
    logic [7:0]    check;
    logic [7:0]    check_partial;
    logic [7:0]    word0_low;
    class_t        cls;
    event_id_t     event_id;
    logic          repeats_id;
    bcid_t         bcid;
    length_t       length;
    logic          bcid_range;
    logic [31:0]   crc;
    length_t       body_count;
    frag_cells_t   cells_seen;
    logic          overrun;
    logic          crc_error;
    logic          length_error;
    logic          accepted;
    logic          dropped;
    logic          duplicate;
    handle_t       handle;
    class_t        event_cls;
    frag_cells_t   grant;
    logic          truncated;
    logic          bcid_mismatch;
    logic          wake_on_accept;
    wake_count_t   wake_count;
    logic          retried;
    retry_time_t   retry_time;
    logic          wait_expired;
    logic          closed;
  } front_t;

  // Accepted fragment whose cells, links and descriptor are being finished
  typedef struct packed {
    handle_t     handle;
    class_t      cls;
    class_t      event_cls;
    frag_cells_t grant;
    frag_cells_t cells;
    frag_cells_t unused;
    length_t     stored_words;
    length_t     length;
    bcid_t       bcid;
    frag_flags_t flags;
  } back_t;

  // Handles whose descriptor a port has closed and not yet written
  typedef struct packed {
    logic    back_valid;
    handle_t back_handle;
    logic    front_valid;
    handle_t front_handle;
  } desc_pending_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
