// Top-level testbench support

package evb_tb_pkg;
  import evb_pkg::*;

  // Buffer sizes for words handed to the reference model
  localparam int unsigned MaxFragWords = 3 + MaxPayloadWords + 1 + 64;
  localparam int unsigned MaxEventBeats = 2 + NumPorts * (1 + MaxPayloadWords / BeatWords);
  localparam int unsigned MaxEventWords = MaxEventBeats * BeatWords;

  // Input duty and output rate targets hold for the full build only
  localparam bit FullBuild = NumPorts == 16 && NumCells == 32768 && NumHandles == 512;

  // Header ID window register, statistic and record type
  localparam logic [11:0] IdWindowRegister = 12'h130;
  localparam logic [11:0] OutOfWindowStatistic = 12'h5A8;
  localparam int unsigned OutOfWindowRecord = 6;
  localparam logic [31:0] IdWindowLargest = 32'h2000_0000;

  // Spy misses statistic
  localparam logic [11:0] SpyMissesStatistic = 12'h5AC;

  // Seeded generator
  class tb_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    // Uniform integer from lo to hi inclusive
    function int range(int lo, int hi);
      bit [31:0] span;
      if (hi <= lo) return lo;
      span = 32'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // CRC-32 of zlib, one table lookup per byte
  bit [31:0] crc_table[256];
  bit crc_table_ready;

  function automatic void crc_table_init();
    bit [31:0] value;
    for (int i = 0; i < 256; i++) begin
      value = 32'(i);
      for (int b = 0; b < 8; b++) begin
        value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
      end
      crc_table[i] = value;
    end
    crc_table_ready = 1'b1;
  endfunction

  // Fold one word into a running CRC, bytes least significant first
  function automatic bit [31:0] crc32_word(bit [31:0] crc, bit [31:0] word);
    bit [31:0] next_crc;
    if (!crc_table_ready) crc_table_init();
    next_crc = crc;
    for (int b = 0; b < 4; b++) begin
      next_crc = crc_table[(next_crc[7:0]^word[8*b+:8])] ^ (next_crc >> 8);
    end
    return next_crc;
  endfunction

  function automatic bit [31:0] crc32_words(input int words[], input int first, input int count);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = first; i < first + count; i++) begin
      crc = crc32_word(crc, words[i]);
    end
    return ~crc;
  endfunction

  // Header check over the event ID, word 2 and the low byte of word 0
  function automatic bit [7:0] header_check(bit [31:0] word0, bit [31:0] word1, bit [31:0] word2);
    bit [7:0] bytes[9];
    bit [7:0] crc;
    bytes = '{
        word1[31:24],
        word1[23:16],
        word1[15:8],
        word1[7:0],
        word2[31:24],
        word2[23:16],
        word2[15:8],
        word2[7:0],
        word0[7:0]
    };
    crc = 8'h00;
    foreach (bytes[i]) begin
      crc ^= bytes[i];
      for (int b = 0; b < 8; b++) begin
        crc = crc[7] ? ((crc << 1) ^ 8'h07) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // Link faults
  typedef enum int {
    FaultNone,
    FaultPayloadBit,
    FaultCrc,
    FaultHeaderBit,
    FaultMarker,
    FaultReserved,
    FaultLengthRange,
    FaultTlastHeader,
    FaultTlastEarly,
    FaultTlastLate,
    FaultBcidRange,
    FaultBcidMismatch
  } fault_e;

  // One fragment as the link sends it
  class tb_frag;
    int words[];
    int port;
    bit [31:0] event_id;
    int cls;
    int length;
    int bcid;
    fault_e fault;
    // Link timing
    int gap;
    longint not_before;
    int accept_index;
    int accept_delay;
    int bubble_percent;

    function new();
      gap = 0;
      not_before = 0;
      accept_index = -1;
      accept_delay = 0;
      bubble_percent = 0;
      fault = FaultNone;
    endfunction

    function tb_frag copy();
      tb_frag twin;
      twin = new();
      twin.words = new[words.size()] (words);
      twin.port = port;
      twin.event_id = event_id;
      twin.cls = cls;
      twin.length = length;
      twin.bcid = bcid;
      twin.fault = fault;
      twin.gap = gap;
      twin.not_before = not_before;
      twin.accept_index = accept_index;
      twin.accept_delay = accept_delay;
      twin.bubble_percent = bubble_percent;
      return twin;
    endfunction
  endclass

  // Build a fragment and apply one link fault
  function automatic tb_frag make_frag(tb_rng rng, int port, bit [31:0] event_id, int cls, int bcid,
                                       int length, fault_e fault = FaultNone);
    tb_frag frag;
    bit [31:0] word0;
    bit [31:0] word2;
    int declared;
    int sent;
    int extra;

    frag = new();
    frag.port = port;
    frag.event_id = event_id;
    frag.cls = cls;
    frag.bcid = bcid;
    frag.length = length;
    frag.fault = fault;

    // Choose the declared and sent payload lengths
    declared = length;
    sent = length;
    extra = rng.range(1, 7);
    case (fault)
      FaultLengthRange: begin
        declared = MaxPayloadWords + 1;
        sent = rng.range(0, 8);
      end
      FaultTlastEarly: begin
        if (length == 0) declared = extra;
        else sent = (length > extra) ? length - extra : 0;
      end
      FaultTlastLate: sent = length + extra;
      default: ;
    endcase

    // Fill in the header
    word0 = {FragMarker, 8'h00, 6'b0, 2'(cls)};
    if (fault == FaultReserved) word0[2+rng.range(0, 5)] = 1'b1;
    word2 = {3'b0, 13'(declared), 4'b0, 12'(bcid)};
    word0[15:8] = header_check(word0, event_id, word2);
    if (fault == FaultMarker) word0[16+rng.range(0, 15)] ^= 1'b1;

    frag.words = new[sent + 4];
    frag.words[0] = word0;
    frag.words[1] = event_id;
    frag.words[2] = word2;

    // Fill the payload, tagged with port and word index
    for (int i = 0; i < sent; i++) begin
      frag.words[3+i] = {12'(rng.next()), 8'(port), 12'(i)};
    end
    frag.words[sent+3] = crc32_words(frag.words, 0, sent + 3);

    // Apply faults that follow the CRC
    case (fault)
      FaultPayloadBit: begin
        if (sent > 0) frag.words[3+rng.range(0, sent-1)] ^= 32'h1 << rng.range(0, 31);
        else frag.words[3] ^= 32'h1 << rng.range(0, 31);
      end
      FaultCrc: frag.words[sent+3] ^= 32'h1 << rng.range(0, 31);
      FaultHeaderBit: frag.words[rng.range(1, 2)] ^= 32'h1 << rng.range(0, 31);
      FaultTlastHeader: frag.words = new[rng.range(1, 3)] (frag.words);
      default: ;
    endcase
    return frag;
  endfunction

  // Fragment queue and send state of one port
  class tb_link;
    tb_frag frags[$];
    tb_frag current;
    int index;
    longint first_cycle;
    longint last_end;
    int sent;

    function new();
      current = null;
      index = 0;
      last_end = 0;
      sent = 0;
    endfunction

    function bit idle();
      return current == null && frags.size() == 0;
    endfunction

    // Drop the fragment in progress, as a reset does
    function void abort();
      current = null;
      index   = 0;
    endfunction
  endclass

  // Registers and payload words of one frozen event as the spy read them
  class tb_spy_capture;
    logic [31:0] status;
    logic [31:0] event_id;
    logic [31:0] info;
    logic [31:0] ports;
    logic [31:0] charged;
    logic [31:0] frag_len[16];
    logic [31:0] frag_info[16];
    logic [31:0] value[int];
    bit error[int];
    int reads;

    function new();
      reads = 0;
      foreach (frag_len[p]) begin
        frag_len[p]  = '0;
        frag_info[p] = '0;
      end
    endfunction

    static function int key(int port, int word);
      return port * 8192 + word;
    endfunction

    function bit known(int port, int word);
      return value.exists(key(port, word));
    endfunction
  endclass

  // One error record as popped, with the cycle it was queued in testbench time
  typedef struct {
    int kind;
    int cls;
    int port;
    bit [31:0] event_id;
    longint queued;
  } tb_record_t;

  // One trigger accept waiting to be sent
  typedef struct {
    bit [63:0] word;
    int index;
    longint not_before;
  } accept_t;

  function automatic bit [63:0] accept_word(bit [31:0] event_id, int bcid, int cls, int hint,
                                            bit hint_valid);
    return {15'b0, hint_valid, 2'(hint), 2'(cls), 12'(bcid), event_id};
  endfunction

endpackage
