// Types shared by the gated egress blocks
package abt_egate_pkg;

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

  // One gate list entry as the run pass and the cycle engine read it
  typedef struct packed {
    logic [7:0]  gates;
    logic [31:0] interval;
    logic [31:0] start_ns;  // offset into the cycle
    logic [31:0] end_ns;
  } abt_egate_slot_t;

endpackage
