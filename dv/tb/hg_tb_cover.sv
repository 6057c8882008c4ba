module hg_tb_cover
  import hg_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            in_event_valid_i,
    input logic                            in_event_ready_i,
    input hg_in_event_t                    in_event_i,
    input logic         [HG_MAC_PORTS-1:0] rx_dropped_i,
    input logic         [    HG_PORTS-1:0] eg_event_valid_i,
    input logic         [    HG_PORTS-1:0] eg_event_ready_i,
    input hg_eg_event_t [    HG_PORTS-1:0] eg_event_i,
    input logic         [HG_MAC_PORTS-1:0] dispatch_event_valid_i,
    input logic         [HG_MAC_PORTS-1:0] dispatch_event_ready_i,
    input hg_eg_event_t [HG_MAC_PORTS-1:0] dispatch_event_i,
    input logic         [    HG_PORTS-1:0] queue_discard_valid_i,
    input logic         [    HG_PORTS-1:0] fetch_valid_i,
    input logic         [    HG_PORTS-1:0] fetch_ready_i,
    input hg_fetch_t    [    HG_PORTS-1:0] fetch_i,
    input hg_epoch_t    [    HG_PORTS-1:0] epoch_i,
    input logic                            validate_done_i,
    input logic                            commit_activated_i,
    input logic                            commit_refused_i,
    input hg_timebus_t                     timebus_i,
    input logic                            sync_step_valid_i
);

  logic bank_flip;
  logic running_q;
  logic active_q;
  logic tt_launch;

  covergroup ingress with function sample (hg_in_reason_e value);
    reason: coverpoint value {
      bins forwarded = {HG_IN_FORWARDED};
      bins fcs = {HG_IN_FCS};
      bins runt = {HG_IN_RUNT};
      bins oversize = {HG_IN_OVERSIZE};
      bins code = {HG_IN_CODE};
      bins truncated = {HG_IN_TRUNCATED};
      bins miss = {HG_IN_MISS};
      bins stream_invalid = {HG_IN_STREAM_INVALID};
      bins tt_window = {HG_IN_TT_WINDOW};
      bins tt_length = {HG_IN_TT_LENGTH};
      bins tt_unsync = {HG_IN_TT_UNSYNC};
      bins tt_slot_full = {HG_IN_TT_SLOT_FULL};
      bins rc_policed = {HG_IN_RC_POLICED};
      bins be_rate = {HG_IN_BE_RATE};
      bins buffer = {HG_IN_BUFFER};
      bins rx_dropped = {HG_IN_RX_DROPPED};
    }
  endgroup

  covergroup egress with function sample (hg_eg_kind_e value);
    kind: coverpoint value {
      bins sent = {HG_EG_SENT};
      bins ecc_abort = {HG_EG_ECC_ABORT};
      bins tt_late = {HG_EG_TT_LATE};
      bins reset_drop = {HG_EG_RESET_DROP};
      bins late_launch = {HG_EG_LATE_LAUNCH};
      bins queue_discard = {HG_EG_QUEUE_DISCARD};
      bins scrubbed = {HG_EG_SCRUBBED};
      bins gap_drop = {HG_EG_GAP_DROP};
      bins tt_empty = {HG_EG_TT_EMPTY};
      bins underrun = {HG_EG_UNDERRUN};
      bins sync_late = {HG_EG_SYNC_LATE};
    }
  endgroup

  covergroup schedule;
    validate_done: coverpoint validate_done_i {bins seen = {1'b1};}
    commit_activated: coverpoint commit_activated_i {bins seen = {1'b1};}
    commit_refused: coverpoint commit_refused_i {bins seen = {1'b1};}
    commit_pending: coverpoint epoch_i[0].pending {bins seen = {1'b1};}
    bank_flip: coverpoint bank_flip {bins seen = {1'b1};}
  endgroup

  covergroup timing;
    stepped: coverpoint timebus_i.stepped {bins seen = {1'b1};}
    servo_step: coverpoint sync_step_valid_i {bins seen = {1'b1};}
    tt_launch: coverpoint tt_launch {bins seen = {1'b1};}
  endgroup

  ingress  ingress_cover = new();
  egress   egress_cover = new();
  schedule schedule_cover = new();
  timing   timing_cover = new();

  // a flip is a change of the active bank while the schedule runs
  assign bank_flip = running_q && epoch_i[0].running && epoch_i[0].active != active_q;

  always_comb begin
    tt_launch = 1'b0;
    for (int port = 0; port < HG_MAC_PORTS; port++) begin
      if (fetch_valid_i[port] && fetch_ready_i[port] && fetch_i[port].launch_valid
          && fetch_i[port].tclass == HG_TC_TT) begin
        tt_launch = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (in_event_valid_i && in_event_ready_i) ingress_cover.sample(in_event_i.reason);
      if (rx_dropped_i != '0) ingress_cover.sample(HG_IN_RX_DROPPED);
      if (queue_discard_valid_i != '0) egress_cover.sample(HG_EG_QUEUE_DISCARD);
      for (int port = 0; port < HG_PORTS; port++) begin
        if (eg_event_valid_i[port] && eg_event_ready_i[port])
          egress_cover.sample(eg_event_i[port].kind);
      end
      for (int port = 0; port < HG_MAC_PORTS; port++) begin
        if (dispatch_event_valid_i[port] && dispatch_event_ready_i[port]) begin
          egress_cover.sample(dispatch_event_i[port].kind);
        end
      end
      schedule_cover.sample();
      timing_cover.sample();
    end
    running_q <= rst_ni && epoch_i[0].running;
    active_q  <= epoch_i[0].active;
  end

endmodule

bind hg_top hg_tb_cover u_tb_cover (
    .clk_i                 (clk_core_i),
    .rst_ni                (rst_core_n),
    .in_event_valid_i      (in_event_valid),
    .in_event_ready_i      (in_event_ready),
    .in_event_i            (in_event),
    .rx_dropped_i          (rx_dropped),
    .eg_event_valid_i      (eg_event_valid),
    .eg_event_ready_i      (eg_event_ready),
    .eg_event_i            (eg_event),
    .dispatch_event_valid_i(dispatch_event_valid),
    .dispatch_event_ready_i(dispatch_event_ready),
    .dispatch_event_i      (dispatch_event),
    .queue_discard_valid_i (queue_discard_valid),
    .fetch_valid_i         (fetch_valid),
    .fetch_ready_i         (fetch_ready),
    .fetch_i               (fetch),
    .epoch_i               (epoch),
    .validate_done_i       (validate_done),
    .commit_activated_i    (commit_activated),
    .commit_refused_i      (commit_refused),
    .timebus_i             (timebus),
    .sync_step_valid_i     (sync_step_valid)
);
