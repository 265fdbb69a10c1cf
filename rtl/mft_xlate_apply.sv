module mft_xlate_apply
  import mft_pkg::*;
(
    input  logic      [AXI_DATA_W-1:0] i_beat,
    input  logic      [           7:0] i_known,
    input  xlate_op_e                  i_op,
    input  logic      [           2:0] i_entry,
    input  entry_t                     i_new_entry,
    input  entry_t                     i_expected,
    input  logic                       i_read_poison,
    input  logic                       i_read_fail,
    output logic      [AXI_DATA_W-1:0] o_beat,
    output logic                       o_change,
    output entry_t                     o_old_entry,
    output entry_t                     o_written,
    output logic                       o_success,
    output logic                       o_poison_now,
    output logic                       o_hidden,
    output logic                       o_fail,
    output logic                       o_rsp_at_take
);

  entry_t current;
  logic   known;
  logic   poison_now;
  logic   fail;
  logic   match;
  logic   blind;

  assign current = i_beat[ENTRY_W*i_entry+:ENTRY_W];
  assign known = i_known[i_entry];

  // an entry that a failed read left unknown is poisoned or failed, never used
  assign poison_now = i_read_poison && !known;
  assign fail = i_read_fail && !known && !i_read_poison;
  assign match = !poison_now && !fail && (current == i_expected);

  // An UPDATE needs no old value, so it is written after any failed read. Its record says the old
  // value was hidden, which makes the block manager recount.
  assign blind = (poison_now || fail) && (i_op == XOP_UPDATE);

  always_comb begin
    o_change  = 1'b0;
    o_written = i_new_entry;
    o_success = 1'b0;
    case (i_op)
      XOP_LOOKUP: begin
        o_change  = poison_now;
        o_written = (poison_now || fail) ? ENTRY_POISON : current;
        o_success = !fail;
      end
      XOP_UPDATE: begin
        o_change  = 1'b1;
        o_success = 1'b1;
      end
      XOP_CAS: begin
        o_change  = poison_now || match;
        o_written = poison_now ? ENTRY_POISON : i_new_entry;
        o_success = match;
      end
      default: begin
        o_change  = 1'b0;
        o_success = 1'b1;
      end
    endcase
  end

  always_comb begin
    o_beat = i_beat;
    if (o_change) begin
      o_beat[ENTRY_W*i_entry+:ENTRY_W] = o_written;
    end
  end

  assign o_old_entry = (poison_now || fail) ? ENTRY_POISON : current;
  assign o_poison_now = poison_now;
  assign o_hidden = poison_now || blind;
  assign o_fail = fail;
  assign o_rsp_at_take = o_change && ((i_op == XOP_UPDATE) || o_success);

endmodule
