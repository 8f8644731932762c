// Loss recovery types

package isz_loss_pkg;

  import isz_pkg::*;

  // Order-wait NACK carried with a follow-up, naming the refused copy
  typedef struct packed {
    logic     valid;
    logic     req_window;
    psn_t     psn;
    rsn_t     rsn;
    pidx_t    itt_idx;
    attempt_t attempt;
    code_t    code;
  } fu_note_t;

  typedef struct packed {
    conn_t    conn;
    fu_note_t note;
  } fu_evt_t;

endpackage
