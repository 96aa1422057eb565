// Types shared by the parts of the buffer manager
package abt_bufm_pkg;

  // How a frame left the write port
  typedef enum logic [1:0] {
    EndCommit   = 2'd0,
    EndAbort    = 2'd1,
    EndNoBuffer = 2'd2
  } abt_bufm_end_e;

  // Frame end as admission sees it. The rest of the descriptor is in the
  // frame table.
  typedef struct packed {
    abt_bufm_end_e              kind;
    logic [abt_pkg::CellW:0]    cells;
    logic [abt_pkg::CellW-1:0]  head;
    logic [abt_pkg::CellW-1:0]  tail;
    logic [abt_pkg::ClassW-1:0] tclass;
  } abt_bufm_end_t;

  // Row of the read FIFO with what the beat splitter needs
  typedef struct packed {
    logic                      frame_last;
    logic [1:0]                beats_less_one;
    logic [abt_pkg::KeepW-1:0] last_keep;
  } abt_bufm_row_meta_t;

endpackage
