// Shared types, sizes and constants of the block
package abt_pkg;

  // Stream ports
  localparam int unsigned DataW = 64;
  localparam int unsigned KeepW = DataW / 8;

  // Buffer sizes (per direction)
  localparam int unsigned Cells = 2048;
  localparam int unsigned CellW = 11;  // pointer width at full size; smaller builds use the low bits
  localparam int unsigned CellBytes = 64;
  localparam int unsigned RowW = 256;
  localparam int unsigned LenW = 14;

  // Classes, streams and sequence numbers
  localparam int unsigned Classes = 8;
  localparam int unsigned ClassW = 3;
  localparam int unsigned Streams = 256;
  localparam int unsigned StreamIndexW = 8;
  localparam int unsigned StreamW = 12;
  localparam logic [StreamW-1:0] StreamNone = 12'hFFF;
  localparam int unsigned SeqW = 16;

  // Hold wheel and sorter
  localparam int unsigned Slots = 2048;
  localparam int unsigned SlotNs = 256;
  localparam int unsigned SorterEntries = 16;

  // Gate control list
  localparam int unsigned QbvEntries = 64;
  localparam int unsigned QbvIndexW = 6;

  // Frame limits in port bytes (FCS not on the port)
  localparam int unsigned MinLen = 60;
  localparam int unsigned MaxLenReset = 9212;
  localparam int unsigned MaxLenLimit = 9212;
  localparam int unsigned TrailerBytes = 16;

  // Cells kept back for the frame being written: a MaxLenLimit frame, the
  // free list's last cell, which the prefetcher never takes, and the two
  // cells the next frame can take before a dropped chain is back on the list
  localparam int unsigned InFlightReserve = (MaxLenLimit + CellBytes - 1) / CellBytes + 1 + 2;
  localparam logic [3:0] TrailerVersion = 4'd1;

  // Ethernet and gPTP constants
  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [3:0] PtpMsgSync = 4'h0;

  // 64 ns + 16 fraction bits, the format of tuser, the trailer and correctionField << 16
  typedef struct packed {
    logic [63:0] ns;
    logic [15:0] frac;
  } abt_time_t;

  localparam int unsigned TimeW = $bits(abt_time_t);

  // Signed time offset in the same scaling, two's complement over 80 bits
  typedef logic [79:0] abt_offset_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
  } abt_beat_t;

  typedef struct packed {
    logic sync;  // gPTP Sync message (EtherType 0x88F7, message type 0)
    logic vlan;  // one 802.1Q tag present
    logic hold;  // stream is held until its release time
  } abt_flags_t;

  // Travels with a frame from unit to unit
  typedef struct packed {
    logic [CellW-1:0]   head;
    logic [CellW-1:0]   tail;
    logic [LenW-1:0]    len;
    logic [ClassW-1:0]  tclass;
    logic [StreamW-1:0] stream;
    logic [SeqW-1:0]    seq;
    abt_flags_t         flags;
    abt_time_t          ingress;
  } abt_desc_t;

  // Return of a committed chain to the free list
  typedef struct packed {
    logic [CellW-1:0]  head;
    logic [CellW-1:0]  tail;
    logic [CellW:0]    cells;
    logic [ClassW-1:0] tclass;
  } abt_free_t;

  typedef enum logic [4:0] {
    DropMacError       = 5'd0,
    DropRunt           = 5'd1,
    DropEarlyLast      = 5'd2,
    DropOversize       = 5'd3,
    DropTrailerCrc     = 5'd4,
    DropTrailerVersion = 5'd5,
    DropUnknownStream  = 5'd6,
    DropNoBuffer       = 5'd7,
    DropDuplicate      = 5'd8,
    DropOutOfWindow    = 5'd9,
    DropTooEarly       = 5'd10,
    DropLate           = 5'd11,
    DropOverflow       = 5'd12,
    DropGateWindow     = 5'd13,
    DropStartup        = 5'd14
  } abt_drop_e;

  localparam int unsigned DropReasons = 15;

  // One entry of a stream table. The Ethernet side matches on da, vlan
  // and vid; the radio side uses valid, hold and tclass.
  typedef struct packed {
    logic              valid;
    logic              hold;
    logic [ClassW-1:0] tclass;
    logic              vlan;
    logic [11:0]       vid;
    logic [47:0]       da;
  } abt_stream_entry_t;

  typedef struct packed {
    logic [LenW-1:0]        max_len;
    logic [7:0][ClassW-1:0] pcp_class;
    logic [ClassW-1:0]      default_class;
  } abt_parse_cfg_t;

  typedef struct packed {
    logic [Classes-1:0][CellW:0] reserve;
    logic [Classes-1:0][CellW:0] shared_limit;
  } abt_quota_cfg_t;

  typedef struct packed {
    logic [15:0] forward_limit;
    logic [7:0] resync_run;
    logic [15:0] timeout;  // units of 65,536 ns, 0 disables
  } abt_seq_cfg_t;

  typedef struct packed {
    logic [31:0] bridge_delay;    // ns
    logic [31:0] max_hold;        // ns
    logic [31:0] late_tolerance;  // ns
    logic [3:0]  slot_limit;
  } abt_hold_cfg_t;

  // Time base commands, each value qualified by its write strobe
  typedef struct packed {
    logic        incr_write;
    logic [39:0] incr;        // 8 integer + 32 fraction bits of ns per cycle
    logic        trim_write;
    logic [31:0] trim;        // signed, units of 1/256 ppb
    logic        load_write;
    abt_time_t   load_time;
    logic        step_write;
    abt_offset_t step;        // signed
    logic        slew_write;
    logic [47:0] slew;        // signed, 32 ns + 16 fraction bits
    logic [23:0] slew_rate;   // largest change of the increment, units of 2^-32 ns
  } abt_tbase_ctl_t;

  typedef struct packed {
    logic        valid;
    abt_offset_t size;   // signed
  } abt_step_t;

  typedef struct packed {
    logic [7:0]  gates;
    logic [31:0] interval;  // ns
  } abt_gate_entry_t;

  typedef struct packed {
    logic                 enable;
    logic                 entry_write;
    logic [QbvIndexW-1:0] entry_index;
    abt_gate_entry_t      entry;
    logic [63:0]          base_time;       // ns
    logic [31:0]          cycle_time;      // ns
    logic [QbvIndexW:0]   list_length;     // 1 to 64
    logic                 change_request;
  } abt_qbv_ctl_t;

  typedef struct packed {
    logic oper_bank;
    logic change_pending;
    logic oper_valid;
  } abt_qbv_status_t;

  // Cells taken by a frame of len bytes
  function automatic logic [CellW:0] abt_cells(input logic [LenW-1:0] len);
    logic [LenW:0] rounded;
    rounded = {1'b0, len} + (LenW + 1)'(CellBytes - 1);
    return (CellW + 1)'(rounded >> $clog2(CellBytes));
  endfunction

endpackage
