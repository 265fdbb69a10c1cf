module mft_gc_victim
  import mft_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter bit CONTEXT = 1'b0
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input mft_cfg_t          i_cfg,
    input logic              i_running,
    input logic     [SB_W:0] i_free_count,
    input logic              i_recount_busy,
    input seq_t              i_durable_slow,
    input logic              i_host_placed,

    // maintenance requests, maintenance context only
    input  logic       i_maint_valid,
    output logic       o_maint_ready,
    input  maint_req_t i_maint,

    // victim channel
    output logic        o_vreq_valid,
    input  logic        i_vreq_ready,
    output victim_req_t o_vreq,
    input  logic        i_vrsp_valid,
    input  victim_rsp_t i_vrsp,

    // superblock commands
    output logic        o_cmd_valid,
    input  logic        i_cmd_ready,
    output sb_cmd_t     o_cmd,
    input  logic        i_cmd_rsp_valid,
    input  sb_cmd_rsp_t i_cmd_rsp,

    // journal barrier, read epochs and relocation generations
    output logic o_jbar_valid,
    input  logic i_jbar_ready,
    input  logic i_jbar_done,
    output logic o_epoch_req,
    input  logic i_epoch_ack,
    output logic o_gen_req,
    input  logic i_gen_clear,

    // die walks
    output logic o_scan_start,
    output logic o_scan_erase,
    output sb_t  o_sb,
    input  logic i_scan_busy,
    input  logic i_check_idle,
    input  logic i_offer_idle,
    input  logic i_resolve_idle,

    // erases
    input logic i_erase_issued,
    input logic i_erase_done,
    input logic i_erase_fail,

    output logic o_seal,

    // parked victims
    output logic o_log_valid,
    input  logic i_log_ready,

    // state seen by pacing and the relocation stream
    output logic        o_taken,
    output victim_rsp_t o_victim,
    output logic        o_active
);

  localparam int unsigned RETRY = 256;
  localparam int unsigned RETRY_W = $clog2(RETRY);
  localparam int unsigned ERASE_W = 10;
  localparam int unsigned LEAST_GAIN = SLOTS_PER_GROUP;
  localparam int unsigned LEAST_GAIN_IDLE = 4 * SLOTS_PER_GROUP;

  typedef enum logic [4:0] {
    V_IDLE,
    V_ASK,
    V_ASK_WAIT,
    V_ELIGIBLE,
    V_GEN,
    V_FIRST_COUNT,
    V_FIRST_COUNT_WAIT,
    V_SCAN_START,
    V_SCAN,
    V_SEAL,
    V_RESOLVE,
    V_JBAR,
    V_JBAR_WAIT,
    V_COUNT,
    V_COUNT_WAIT,
    V_RECOUNT,
    V_PARK,
    V_PARK_WAIT,
    V_PARK_LOG,
    V_EPOCH,
    V_ERASING,
    V_ERASING_WAIT,
    V_ERASE_START,
    V_ERASE,
    V_FINISH,
    V_FINISH_WAIT,
    V_RELEASE,
    V_RELEASE_WAIT
  } victim_state_e;

  victim_state_e state_r;
  victim_rsp_t victim_r;
  sb_t named_r;
  logic [RETRY_W-1:0] retry_r;
  logic recounted_r;
  logic unchecked_r;
  logic failed_r;
  logic [ERASE_W-1:0] erases_r;
  logic host_victim;
  logic want;
  logic low_gain;

  assign host_victim = victim_r.stream == STREAM_HOT || victim_r.stream == STREAM_COLD;

  // the policy context starts below GC_START, the maintenance context on a request
  if (CONTEXT == 1'(CTX_POLICY)) begin : g_policy
    logic host_seen_r;
    logic gave_back_r;

    assign want = i_running && retry_r == '0 && i_free_count < i_cfg.gc_start && !gave_back_r;
    assign o_maint_ready = 1'b0;

    // Above the reserve a victim must free a group, because the pad of its last relocation
    // group can take as many slots, and with the host idle four groups, because its barrier and
    // naming cost metadata groups too. Otherwise moving it can keep the pool below GC_START. At
    // the reserve one that frees nothing is given back too, because moving it would only shift
    // the reserve into the relocation stream.
    slots_t least_gain;
    logic [SB_W:0] gave_back_free_r;

    assign least_gain = i_free_count <= i_cfg.reserve ? slots_t'(1) :
        host_seen_r ? slots_t'(LEAST_GAIN) : slots_t'(LEAST_GAIN_IDLE);
    assign low_gain = i_vrsp.valid >= i_vrsp.capacity || i_vrsp.capacity - i_vrsp.valid < least_gain;

    // host writes since the last policy victim, and the wait after a give-back
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        host_seen_r <= 1'b0;
        gave_back_r <= 1'b0;
      end else begin
        host_seen_r <= i_host_placed || (host_seen_r && !o_taken);
        if (i_host_placed) begin
          gave_back_r <= 1'b0;
        end else if (state_r == V_RELEASE_WAIT && i_cmd_rsp_valid) begin
          gave_back_r <= 1'b1;
        end else if (i_free_count != gave_back_free_r) begin
          gave_back_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (state_r == V_RELEASE_WAIT && i_cmd_rsp_valid) begin
        gave_back_free_r <= i_free_count;
      end
    end
  end else begin : g_maint
    assign want = i_running && i_maint_valid;
    assign o_maint_ready = state_r == V_IDLE && want;
    assign low_gain = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= V_IDLE;
      retry_r <= '0;
      recounted_r <= 1'b0;
      unchecked_r <= 1'b0;
      failed_r <= 1'b0;
    end else begin
      if (retry_r != '0) begin
        retry_r <= retry_r - 1'b1;
      end

      case (state_r)
        V_IDLE: begin
          if (want) begin
            state_r <= V_ASK;
          end
        end
        V_ASK: begin
          if (i_vreq_ready) begin
            state_r <= V_ASK_WAIT;
          end
        end
        V_ASK_WAIT: begin
          if (i_vrsp_valid) begin
            if (i_vrsp.found && low_gain) begin
              state_r <= V_RELEASE;
            end else if (i_vrsp.found) begin
              state_r <= V_ELIGIBLE;
            end else begin
              state_r <= V_IDLE;
              retry_r <= RETRY_W'(RETRY - 1);
            end
          end
        end
        V_ELIGIBLE: begin
          if (host_victim) begin
            if (victim_r.close_stamp <= i_durable_slow) begin
              state_r <= V_FIRST_COUNT;
            end
          end else begin
            state_r <= V_GEN;
          end
        end
        V_GEN: begin
          if (i_gen_clear) begin
            state_r <= V_FIRST_COUNT;
          end
        end

        // nothing maps into the victim any more once the wait is over, so a count of zero
        // skips the slot checks and goes on to the erase conditions
        V_FIRST_COUNT: begin
          if (i_cmd_ready) begin
            state_r <= V_FIRST_COUNT_WAIT;
          end
        end
        V_FIRST_COUNT_WAIT: begin
          if (i_cmd_rsp_valid) begin
            unchecked_r <= i_cmd_rsp.valid == '0;
            state_r <= i_cmd_rsp.valid == '0 ? V_JBAR : V_SCAN_START;
          end
        end
        V_SCAN_START: state_r <= V_SCAN;
        V_SCAN: begin
          if (!i_scan_busy && i_check_idle && i_offer_idle) begin
            state_r <= V_SEAL;
          end
        end
        V_SEAL: state_r <= V_RESOLVE;
        V_RESOLVE: begin
          if (i_resolve_idle) begin
            state_r <= V_JBAR;
          end
        end
        V_JBAR: begin
          if (i_jbar_ready) begin
            state_r <= V_JBAR_WAIT;
          end
        end
        V_JBAR_WAIT: begin
          if (i_jbar_done) begin
            state_r <= V_COUNT;
            recounted_r <= 1'b0;
          end
        end
        V_COUNT: begin
          if (i_cmd_ready) begin
            state_r <= V_COUNT_WAIT;
          end
        end
        V_COUNT_WAIT: begin
          if (i_cmd_rsp_valid) begin
            if (i_cmd_rsp.valid == '0) begin
              state_r <= V_EPOCH;
            end else if (recounted_r) begin
              state_r <= V_PARK;
            end else begin
              state_r <= V_RECOUNT;
            end
          end
        end
        V_RECOUNT: begin
          if (!i_recount_busy) begin
            state_r <= V_COUNT;
            recounted_r <= 1'b1;
          end
        end
        V_PARK: begin
          if (i_cmd_ready) begin
            state_r <= V_PARK_WAIT;
          end
        end
        V_PARK_WAIT: begin
          if (i_cmd_rsp_valid) begin
            state_r <= V_PARK_LOG;
          end
        end
        V_PARK_LOG: begin
          if (i_log_ready) begin
            state_r <= V_IDLE;
          end
        end
        V_EPOCH: begin
          if (i_epoch_ack) begin
            state_r <= V_ERASING;
          end
        end
        V_ERASING: begin
          if (i_cmd_ready) begin
            state_r <= V_ERASING_WAIT;
          end
        end
        V_ERASING_WAIT: begin
          if (i_cmd_rsp_valid) begin
            state_r  <= V_ERASE_START;
            failed_r <= 1'b0;
          end
        end
        V_ERASE_START: state_r <= V_ERASE;
        V_ERASE: begin
          if (!i_scan_busy && erases_r == '0) begin
            state_r <= V_FINISH;
          end
        end
        V_FINISH: begin
          if (i_cmd_ready) begin
            state_r <= V_FINISH_WAIT;
          end
        end
        V_FINISH_WAIT: begin
          if (i_cmd_rsp_valid) begin
            state_r <= V_IDLE;
          end
        end
        V_RELEASE: begin
          if (i_cmd_ready) begin
            state_r <= V_RELEASE_WAIT;
          end
        end
        V_RELEASE_WAIT: begin
          if (i_cmd_rsp_valid) begin
            state_r <= V_IDLE;
            retry_r <= RETRY_W'(RETRY - 1);
          end
        end
        default: state_r <= V_IDLE;
      endcase

      if (i_erase_fail) begin
        failed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == V_IDLE && want) begin
      named_r <= i_maint.sb;
    end
    if (state_r == V_ASK_WAIT && i_vrsp_valid) begin
      victim_r <= i_vrsp;
    end
  end

  // erases in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erases_r <= '0;
    end else begin
      erases_r <= erases_r + ERASE_W'(i_erase_issued) - ERASE_W'(i_erase_done);
    end
  end

  // requests
  assign o_vreq_valid = state_r == V_ASK;
  assign o_vreq = (CONTEXT == 1'(CTX_POLICY)) ? victim_req_t
'{kind: VR_POLICY, sb: '0}
      : victim_req_t
'{kind: VR_NAMED, sb: named_r};

  always_comb begin
    o_cmd_valid = 1'b0;
    o_cmd = '{op: SBC_READ, sb: victim_r.sb};
    case (state_r)
      V_FIRST_COUNT, V_COUNT: o_cmd_valid = 1'b1;
      V_PARK: begin
        o_cmd_valid = 1'b1;
        o_cmd.op = SBC_PARK;
      end
      V_ERASING: begin
        o_cmd_valid = 1'b1;
        o_cmd.op = SBC_ERASING;
      end
      V_FINISH: begin
        o_cmd_valid = 1'b1;
        o_cmd.op = failed_r ? SBC_RETIRE : SBC_ERASED;
      end
      V_RELEASE: begin
        o_cmd_valid = 1'b1;
        o_cmd.op = SBC_RELEASE;
      end
      default: ;
    endcase
  end

  assign o_jbar_valid = state_r == V_JBAR;
  assign o_epoch_req = state_r == V_EPOCH;
  assign o_gen_req = state_r == V_GEN;
  assign o_scan_start = state_r == V_SCAN_START || state_r == V_ERASE_START;
  assign o_scan_erase = state_r == V_ERASE_START;
  assign o_sb = victim_r.sb;
  assign o_seal = state_r == V_SEAL;
  assign o_log_valid = state_r == V_PARK_LOG;

  assign o_taken = state_r == V_ASK_WAIT && i_vrsp_valid && i_vrsp.found && !low_gain;
  assign o_victim = victim_r;
  assign o_active = state_r > V_ASK_WAIT && state_r < V_RELEASE;

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_free_count, i_maint, i_maint_valid, i_cmd_rsp, i_host_placed};

  // checks
  a_vrsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vrsp_valid |-> state_r == V_ASK_WAIT);
  a_cmd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rsp_valid |-> state_r == V_FIRST_COUNT_WAIT || state_r == V_COUNT_WAIT ||
      state_r == V_PARK_WAIT ||
      state_r == V_ERASING_WAIT || state_r == V_FINISH_WAIT || state_r == V_RELEASE_WAIT);
  a_gainful_taken_at_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == V_ASK_WAIT && i_vrsp_valid && i_vrsp.found && i_free_count <= i_cfg.reserve &&
      i_vrsp.valid < i_vrsp.capacity |=> state_r == V_ELIGIBLE);
  a_cmd_rsp_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rsp_valid |-> i_cmd_rsp.sb == victim_r.sb);
  a_jbar_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jbar_done |-> state_r == V_JBAR_WAIT);
  a_erase_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_erase_done |-> erases_r != '0);
  a_no_metadata_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == V_ELIGIBLE |-> victim_r.stream != STREAM_META);
  a_erase_after_zero_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == V_COUNT_WAIT && i_cmd_rsp_valid && i_cmd_rsp.valid != '0 |=> state_r != V_EPOCH);
  a_zero_count_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == V_COUNT_WAIT && i_cmd_rsp_valid && unchecked_r |-> i_cmd_rsp.valid == '0);
  a_unchecked_after_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == V_FIRST_COUNT_WAIT && i_cmd_rsp_valid |=> unchecked_r == (state_r == V_JBAR));

endmodule
