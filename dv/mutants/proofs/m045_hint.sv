module mutant_hint (
    input logic [2:0] i_state,
    input logic       i_value
);
  (* keep *) logic hint;

  // every state but AN_OFF
  assign hint = i_state != 3'd0 ? i_value : 1'b0;
endmodule

bind mft_journal_anchor mutant_hint u_hint (
    .i_state(state_r),
    .i_value(trunc_pending_r)
);
