package mft_intake_pkg;
  import mft_pkg::*;

  // command table entry
  typedef struct packed {
    logic [1:0]         op;
    lba_t               lba;
    logic [COUNT_W-1:0] count;
  } cmd_entry_t;

  // valid command waiting for the splitter
  typedef struct packed {
    logic [1:0]         op;
    logic               fua;
    lba_t               lba;
    handle_t            handle;
    tag_t               tag;
    logic [COUNT_W-1:0] count;
  } split_t;

  typedef struct packed {
    tag_t       tag;
    logic [3:0] status;
  } reject_t;

endpackage
