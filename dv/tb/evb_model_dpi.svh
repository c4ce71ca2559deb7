// Reference model imports

`ifndef EVB_MODEL_DPI_SVH
`define EVB_MODEL_DPI_SVH

// Pass fixed-size arrays to the open array arguments, because Verilator does
// not pass a dynamic array or queue to a DPI open array.

import "DPI-C" function void evb_model_init(
  input int num_ports,
  input int num_dests,
  input int num_cells,
  input int num_handles
);
import "DPI-C" function void evb_model_reset();
import "DPI-C" function int evb_model_reg_write(
  input int addr,
  input int data,
  input int strobe,
  input int accepted,
  input longint cycle
);
import "DPI-C" function void evb_model_drained(input longint cycle);
import "DPI-C" function int evb_model_reg_expect(
  input  int addr,
  output int value,
  output int exact
);
import "DPI-C" function void evb_model_accept(
  input longint word,
  input longint cycle
);
import "DPI-C" function void evb_model_fragment(
  input int port,
  input int words[],
  input int count,
  input longint first_cycle,
  input longint last_cycle
);
import "DPI-C" function void evb_model_fragment_header(
  input int port,
  input longint word2_cycle
);
import "DPI-C" function void evb_model_port_stall(
  input int port,
  input longint first_cycle,
  input longint last_cycle
);
import "DPI-C" function void evb_model_record_cycle(input longint cycle);
import "DPI-C" function int evb_model_memory_fault(
  input int kind,
  input int port,
  input int event_id,
  input int position,
  input int mask
);
import "DPI-C" function int evb_model_event(
  input int dest,
  input int words[],
  input int keep[],
  input int beats,
  input longint first_cycle,
  input longint last_cycle
);
import "DPI-C" function int evb_model_error_record(
  input int w0,
  input int w1,
  input int w2,
  input int w3
);
import "DPI-C" function int evb_model_finish();
import "DPI-C" function string evb_model_message();
import "DPI-C" function int evb_model_crc32(
  input int words[],
  input int count
);
import "DPI-C" function int evb_model_header_check(
  input int w0,
  input int w1,
  input int w2
);
import "DPI-C" function int evb_model_stat_expect(
  input  int addr,
  output int value,
  output int exact
);
import "DPI-C" function longint evb_model_event_deadline(
  input int event_id,
  input int cls
);

// Range check of a read value, for registers that are not exact
import "DPI-C" function int evb_model_check_read(
  input int addr,
  input int value
);

// Spy: completed reads, FROZEN as the testbench sees it, and the expected
// contents of a held or recently sent event
import "DPI-C" function void evb_model_reg_read(
  input int addr,
  input int value,
  input int error
);
import "DPI-C" function void evb_model_spy_frozen(input int frozen);
import "DPI-C" function int evb_model_spy_event(
  input  int event_id,
  output int info,
  output int ports
);
import "DPI-C" function int evb_model_spy_frag(
  input  int event_id,
  input  int port,
  output int len_word,
  output int info_word
);
import "DPI-C" function int evb_model_spy_word(
  input  int event_id,
  input  int port,
  input  int word,
  output int value,
  output int fault
);
import "DPI-C" function int evb_model_spy_match(
  input int mode,
  input int match,
  input int event_id
);

`endif
