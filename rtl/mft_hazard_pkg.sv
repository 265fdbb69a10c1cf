package mft_hazard_pkg;
  import mft_pkg::*;

  // chain engine events
  typedef enum logic [3:0] {
    CE_NONE        = 4'd0,
    CE_NEW         = 4'd1,
    CE_TOKEN       = 4'd2,
    CE_SEQ         = 4'd3,
    CE_PROG        = 4'd4,
    CE_LOOK_RSP    = 4'd5,
    CE_COMMIT_RSP  = 4'd6,
    CE_EMIT_PUNIT  = 4'd7,
    CE_EMIT_LOOK   = 4'd8,
    CE_EMIT_UPDATE = 4'd9,
    CE_DROP        = 4'd10,
    CE_WAKE        = 4'd11
  } chain_ev_e;

  // tokens: all earlier units sequenced, no earlier write or deallocate open, head of chain
  typedef struct packed {
    logic    gen;
    logic    tok_seq;
    logic    tok_clear;
    logic    tok_head;
    logic    released;
    logic    resolved;
    logic    programmed;
    logic    update_sent;
    logic    done;
    logic    passed_seq;
    logic    passed_clear;
    logic    popped;
    holder_t holder;
    entry_t  ppa;
    logic    replaced;
    logic    dropped;
    logic    pred_valid;
    hz_idx_t pred_idx;
  } dyn_t;

endpackage
