// Types shared by the gated egress blocks
package abt_egate_pkg;

  import abt_pkg::Classes;

  // Kept beside a queued frame's link
  typedef struct packed {
    logic [15:0] need;      // ns of wire time plus the start allowance
    logic        gated;
    logic [31:0] sched_ns;  // low word of S
    logic [15:0] sched_fr;
    logic        sync;
    logic        vlan;
  } abt_egate_entry_t;

  // A frame requested from the buffer, in request order
  typedef struct packed {
    logic        gated;
    logic [31:0] sched_ns;
    logic [15:0] sched_fr;
    logic        sync;
    logic        vlan;
  } abt_egate_frame_t;

  // Run table rows. Runs saturate below 2^31 ns, so 31 bits hold one, and
  // the entry's gates fill the rest of the 256-bit row.
  localparam int unsigned RunW = 31;
  localparam int unsigned TableRowW = 256;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupW = 3;
  // End offsets lie below the cycle time, which is below 2^30 ns
  localparam int unsigned EndW = 30;
  // Longest windows are only compared with a frame's need (16 bits) plus
  // the drop slack, so they saturate at 17 bits
  localparam int unsigned WindowW = 17;

  typedef struct packed {
    logic [Classes-1:0]           gates;
    logic [Classes-1:0][RunW-1:0] runs;
  } abt_egate_row_t;

  // Running entry as the cycle engine takes it
  typedef struct packed {
    logic [7:0]  gates;
    logic [31:0] start_ns;  // offset into the cycle
    logic [31:0] end_ns;
  } abt_egate_slot_t;

endpackage
