// Event table definitions

package evb_table_pkg;
  import evb_pkg::*;

  // Sizes of the lookup structures
  localparam int unsigned TagRowDepth = NumSets;
  localparam int unsigned AcceptSlots = 4;
  localparam int unsigned AcceptSlotW = $clog2(AcceptSlots);
  localparam int unsigned AcceptCountW = $clog2(AcceptSlots + 1);
  localparam int unsigned WakeDelay = 4;

  typedef logic [WayW-1:0] way_t;
  typedef logic [CamW-1:0] cam_index_t;

  // Way state, held in flops
  typedef enum logic [1:0] {
    WayFree = 2'd0,
    WayOpen = 2'd1,
    WayTomb = 2'd2
  } way_state_e;

  // Quarter of the ID space, the top bits of an event ID
  localparam int unsigned QuarterW = 2;
  localparam int unsigned NumQuarters = 2 ** QuarterW;

  typedef logic [QuarterW-1:0] quarter_t;
  typedef logic [NumQuarters-1:0] quarter_mask_t;

  typedef struct packed {
    way_state_e    state;
    close_reason_e reason;
    quarter_t      quarter;
  } way_status_t;

  typedef way_status_t [NumWays-1:0] way_row_status_t;

  // One way of the tag RAM
  typedef struct packed {
    event_id_t event_id;
    class_t    cls;
    handle_t   handle;
    bcid_t     bcid;
  } tag_entry_t;

  typedef tag_entry_t [NumWays-1:0] tag_row_t;

  localparam int unsigned TagRowW = $bits(tag_row_t);

  // Overflow CAM entry
  typedef struct packed {
    logic       valid;
    tag_entry_t entry;
  } cam_entry_t;

  // Where an event sits
  typedef struct packed {
    logic       in_cam;
    set_t       set;
    way_t       way;
    cam_index_t cam;
  } location_t;

  // Tag or CAM write of an open or a dropped event
  typedef struct packed {
    logic       valid;
    logic       tomb;
    location_t  location;
    tag_entry_t entry;
  } tag_write_t;

  // Way write of the opening lane, with the admission kept apart
  typedef struct packed {
    logic               valid;
    logic [NumSets-1:0] set_select;
    logic               admitted;
    logic               lossless;
  } way_write_t;

  // Lookup result of one operation
  typedef struct packed {
    logic          hit_open;
    logic          hit_tomb;
    close_reason_e tomb_reason;
    location_t     location;
    tag_entry_t    entry;
  } lookup_t;

  // Event facts read back at the close
  typedef struct packed {
    event_id_t event_id;
    bcid_t     bcid;
    location_t location;
  } event_info_t;

  localparam int unsigned EventInfoW = $bits(event_info_t);

  // Serial ID register with a valid bit
  typedef struct packed {
    logic      valid;
    event_id_t id;
  } id_reg_t;

  // Event ID with the port that sent it
  typedef struct packed {
    logic      valid;
    port_t     port;
    event_id_t id;
  } id_mark_t;

  // Open of a handle, as the ID lane decides it
  typedef struct packed {
    handle_t handle;
    class_t  cls;
    logic    first_seen;
    port_t   first_port;
    logic    truncated;
  } handle_open_t;

  // Header accepted into an open event
  typedef struct packed {
    handle_t handle;
    port_t   port;
    logic    truncated;
    logic    bcid_mismatch;
  } handle_join_t;

  // Way retire at the close
  typedef struct packed {
    location_t     location;
    close_reason_e reason;
    quarter_t      quarter;
  } retire_t;

  // Quarter of an event ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic quarter_t id_quarter(event_id_t id);
    return id[EventIdW-1-:QuarterW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
