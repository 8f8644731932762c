// Loss recovery types

package isz_loss_pkg;

  import isz_pkg::*;

  // NACK carried with an ACK follow-up
  typedef struct packed {
    logic       valid;
    nack_kind_e kind;
    logic       req_window;
    psn_t       psn;
  } fu_note_t;

  typedef struct packed {
    conn_t    conn;
    fu_note_t note;
  } fu_evt_t;

endpackage
