// Lane F RP path. Handled CNPs and commands wait in gv_cut_queue and issue
// from its window into gv_rp_cut once every older lane T event of their QP has
// issued and no older write to their line is pending, apart from a main slot
// RP write due in the next cycle, whose word a cut takes from the write port,
// and for a chained cut the writes of the cuts of its QP that it follows. A cut
// writes its result back to the RP bank; a command runs a catch-up, applies
// itself to the whole context, writes it back and answers gv_cmd.
module gv_cut_path
  import gv_pkg::*;
  import gv_cache_pkg::*;
#(
    parameter int CUT_DEPTH = 16,
    parameter int LOOKAHEAD = 4,
    parameter int CUT_WRITTEN_VIEWS = 8,
    localparam int FREE_W = $clog2(CUT_DEPTH + 1),
    localparam int VIEWS = LOOKAHEAD + CUT_DEPTH,
    localparam int CUT_TAG_W = 1 + $bits(line_t),
    localparam int WRITE_OFFSET = 1 + CUT_PATH_LAT
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // From lane F
    input  logic                   i_push,
    input  fev_t                   i_push_ev,
    input  line_t                  i_push_line,
    input  firings_t               i_push_firings,
    input  np_entry_t              i_push_np,
    input  np_write_t              i_np_sweep,
    output logic      [FREE_W-1:0] o_free,

    // Issue
    output order_view_t [LOOKAHEAD-1:0] o_head_views,
    output line_t       [LOOKAHEAD-1:0] o_head_lines,
    output logic        [LOOKAHEAD-1:0] o_head_cmd,
    output logic        [LOOKAHEAD-1:0] o_head_chain,
    input  logic        [LOOKAHEAD-1:0] i_order_ok,
    output logic                        o_issue_chain,
    output bank_req_t                   o_bank_req,
    input  logic                        i_grant,

    // RP and TX banks
    output logic    o_rp_re,
    output line_t   o_rp_rline,
    input  rp_ctx_t i_rp_rdata,
    output logic    o_tx_re,
    output line_t   o_tx_rline,
    input  tx_ctx_t i_tx_rdata,
    output logic    o_rp_we,
    output line_t   o_rp_wline,
    output rp_ctx_t o_rp_wdata,
    input  logic    i_main_rp_we,
    input  line_t   i_main_rp_wline,
    input  rp_ctx_t i_main_rp_wdata,
    input  logic    i_main_rp_wsoft = 1'b0,
    output logic    o_tx_we,
    output line_t   o_tx_wline,
    output tx_ctx_t o_tx_wdata,
    output np_write_t o_np_write,

    // gv_rp_cut
    output logic                      o_cut_valid,
    output rp_op_e                    o_cut_op,
    output logic                      o_cut_chain,
    output distance_t                 o_cut_chain_distance,
    output firings_t                  o_cut_chain_firings,
    output logic                      o_late_mark,
    output firings_t                  o_late_firings,
    output rp_ctx_t                   o_cut_rp,
    output tick_t                     o_cut_now,
    output logic      [CUT_TAG_W-1:0] o_cut_tag,
    input  logic                      i_cut_valid,
    input  rp_ctx_t                   i_cut_rp,
    input  logic      [CUT_TAG_W-1:0] i_cut_tag,
    input  logic                      i_cut_busy,

    // Tombstones
    output logic o_tomb_ins_valid,
    output qpn_t o_tomb_ins_qpn,
    output logic o_tomb_ins_inc,
    input  logic i_tomb_full,

    // Command answer
    output logic     o_cmd_rsp_valid,
    output cmd_rsp_t o_cmd_rsp,

    // Result of the last cut written, for lane T
    output logic    o_result_valid,
    output line_t   o_result_line,
    output rp_ctx_t o_result,

    // Views
    output cut_view_t  [            VIEWS-1:0] o_cut_views,
    output line_view_t [            VIEWS-1:0] o_queue_line_views,
    output line_view_t [     WRITE_OFFSET-1:0] o_pipe_line_views,
    output line_view_t [CUT_WRITTEN_VIEWS-1:0] o_written_views,

    // The issued entry leaves the order checks
    output logic o_leave_valid,
    output seq_t o_leave_seq
);

  typedef struct packed {
    logic      cmd;
    logic      chain;
    logic      take_result;
    distance_t distance;
    firings_t  firings;
    line_t     line;
    tick_t     now;
  } pipe_t;

  function automatic logic is_command(fev_kind_e kind);
    return (kind != FEV_CE) && (kind != FEV_CNP);
  endfunction

  // Delay line beside gv_rp_cut, stage 1 is the cycle after the issue
  logic [WRITE_OFFSET:1] pipe_valid_r;
  pipe_t [WRITE_OFFSET:1] pipe_r;

  // A CNP pushed while its predecessor is in the pipe counts from that issue.
  // The youngest entry of the line is its predecessor. One issuing in the push
  // cycle is found by the queue, from its window.
  since_t push_since;
  logic push_pred_cut;

  always_comb begin
    push_since = since_t'(SINCE_NONE);
    push_pred_cut = 1'b0;
    for (int stage = FORWARD_DISTANCE - 1; stage >= 1; stage--) begin
      if (pipe_valid_r[stage] && (pipe_r[stage].line == i_push_line)) begin
        push_since = since_t'(stage);
        push_pred_cut = !pipe_r[stage].cmd;
      end
    end
  end

  // Queue
  logic [LOOKAHEAD-1:0] window_valid;
  logic [LOOKAHEAD-1:0] window_cmd;
  qpn_t [LOOKAHEAD-1:0] window_qpn;
  tick_t [LOOKAHEAD-1:0] window_tick;
  seq_t [LOOKAHEAD-1:0] window_seq;
  line_t [LOOKAHEAD-1:0] window_line;
  logic [LOOKAHEAD-1:0] window_chain;
  logic [LOOKAHEAD-1:0] window_last;
  since_t [LOOKAHEAD-1:0] window_since;
  logic [LOOKAHEAD-1:0] window_take;
  firings_t [LOOKAHEAD-1:0] window_firings;
  logic pop;
  logic [LOOKAHEAD-1:0] picked;

  gv_cut_queue #(
      .CUT_DEPTH(CUT_DEPTH),
      .LOOKAHEAD(LOOKAHEAD)
  ) u_queue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_push            (i_push),
      .i_push_ev         (i_push_ev),
      .i_push_line       (i_push_line),
      .i_push_firings    (i_push_firings),
      .i_push_since      (push_since),
      .i_push_pred_cut   (push_pred_cut),
      .o_free            (o_free),
      .o_window_valid    (window_valid),
      .o_window_cmd      (window_cmd),
      .o_window_qpn      (window_qpn),
      .o_window_tick     (window_tick),
      .o_window_seq      (window_seq),
      .o_window_line     (window_line),
      .o_window_chain    (window_chain),
      .o_window_last     (window_last),
      .o_window_since    (window_since),
      .o_window_take     (window_take),
      .o_window_firings  (window_firings),
      .o_late_mark       (o_late_mark),
      .o_late_firings    (o_late_firings),
      .i_pop             (pop),
      .i_pop_pick        (picked),
      .o_cut_views       (o_cut_views),
      .o_queue_line_views(o_queue_line_views)
  );

  // A window entry chains on the cut it follows when its own flags allow, so
  // the hazard check gets the flag from flops. The pick takes the oldest ready
  // entry rather than the first in window order, because a released follower
  // sits behind younger leaders of other QPs, and under a stream of handled
  // CNPs every cycle it loses there is lost for good. The age order comes from
  // flops, and the pick is one-hot, so the late ready bits only pass AND-OR
  // levels on their way to the bank request.
  logic [LOOKAHEAD-1:0] ready;
  logic [LOOKAHEAD-1:0][LOOKAHEAD-1:0] older;
  tick_t head_tick;
  seq_t head_seq;
  line_t head_line;
  logic head_cmd;
  logic head_chain;
  logic head_take;
  since_t head_since;
  firings_t head_firings;

  // A cut in its predecessor's write cycle passes that write as well
  assign o_head_chain = window_chain | window_take;

  // Age order: older[first][second] when first was accepted before second
  always_comb begin
    for (int first = 0; first < LOOKAHEAD; first++) begin
      for (int second = 0; second < LOOKAHEAD; second++) begin
        older[first][second] = (first != second)
            && key_older(o_head_views[first].key, o_head_views[second].key);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      ready[slot] = window_valid[slot] && i_order_ok[slot] && !i_cut_busy;
    end
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      logic passed;
      passed = 1'b0;
      for (int other = 0; other < LOOKAHEAD; other++) begin
        if (ready[other] && older[other][slot]) passed = 1'b1;
      end
      picked[slot] = ready[slot] && !passed;
    end

    head_tick = '0;
    head_seq = '0;
    head_line = '0;
    head_cmd = 1'b0;
    head_chain = 1'b0;
    head_take = 1'b0;
    head_since = '0;
    head_firings = '0;
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      if (picked[slot]) begin
        head_tick = head_tick | window_tick[slot];
        head_seq = head_seq | window_seq[slot];
        head_line = head_line | window_line[slot];
        head_cmd = head_cmd | window_cmd[slot];
        head_chain = head_chain | window_chain[slot];
        head_take = head_take | window_take[slot];
        head_since = head_since | window_since[slot];
        head_firings = head_firings | window_firings[slot];
      end
    end
  end

  // Issue
  always_comb begin
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      o_head_views[slot].valid = window_valid[slot];
      o_head_views[slot].qpn = window_qpn[slot];
      o_head_views[slot].key.seq = window_seq[slot];
      o_head_views[slot].key.rank = window_cmd[slot] ? RANK_CMD : RANK_RX;
      o_head_lines[slot] = window_line[slot];
      o_head_cmd[slot] = window_cmd[slot];
    end

    o_bank_req = '0;
    o_bank_req.valid = |ready;
    o_bank_req.bank = head_line.way;
    o_bank_req.rp_read = !(head_chain || head_take);
    o_bank_req.tx_read = head_cmd;
    o_bank_req.rp_write = 1'b1;
    o_bank_req.rp_offset = OFFSET_W'(WRITE_OFFSET);
    o_bank_req.tx_write = head_cmd;
    o_bank_req.tx_offset = OFFSET_W'(WRITE_OFFSET);
  end

  assign pop = o_bank_req.valid && i_grant;
  assign o_issue_chain = pop && (head_chain || head_take);
  assign o_leave_valid = pop;
  assign o_leave_seq = head_seq;
  assign o_rp_re = pop && !(head_chain || head_take);
  assign o_rp_rline = head_line;
  assign o_tx_re = pop && head_cmd;
  assign o_tx_rline = head_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[WRITE_OFFSET-1:1], pop};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[1].cmd <= head_cmd;
    pipe_r[1].chain <= head_chain;
    pipe_r[1].take_result <= head_take;
    pipe_r[1].distance <= distance_t'(head_since);
    pipe_r[1].firings <= head_firings;
    pipe_r[1].line <= head_line;
    pipe_r[1].now <= head_tick;
    for (int stage = 2; stage <= WRITE_OFFSET; stage++) pipe_r[stage] <= pipe_r[stage-1];
  end

  // A cut may issue one cycle before the main slot's RP write to its line
  // (gv_ctx_hazard). The array still returns the old word then, so we take
  // the new one from the main slot's write port. A soft write (a visit, or a
  // completion without a byte firing) gives the cut the same result from
  // either word, so we leave it out and keep the select to the hard writes.
  logic    forward;
  rp_ctx_t rp_read;

  assign forward = i_main_rp_we && !i_main_rp_wsoft && (i_main_rp_wline == pipe_r[1].line);

  // A cut issued in its predecessor's write cycle reads the array before that
  // word lands, so it takes the predecessor's result from a register. Lane T
  // takes it the same way.
  rp_ctx_t cut_result_r;
  logic    cut_result_valid_r;
  line_t   cut_result_line_r;

  always_ff @(posedge i_clk) begin
    cut_result_r <= i_cut_rp;
    cut_result_line_r <= pipe_r[WRITE_OFFSET].line;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cut_result_valid_r <= 1'b0;
    else cut_result_valid_r <= pipe_valid_r[WRITE_OFFSET] && !pipe_r[WRITE_OFFSET].cmd;
  end

  assign o_result_valid = cut_result_valid_r;
  assign o_result_line = cut_result_line_r;
  assign o_result = cut_result_r;

  // Chained cuts and takes leave the RP read out of their bank request. A
  // chained cut gets whatever the port returns, which gv_rp_cut ignores.
  always_comb begin
    rp_read = i_rp_rdata;
    if (forward) rp_read = i_main_rp_wdata;
    if (pipe_r[1].take_result) rp_read = cut_result_r;
  end

  assign o_cut_valid = pipe_valid_r[1];
  assign o_cut_op = pipe_r[1].cmd ? RP_OP_CATCHUP : RP_OP_CUT;
  assign o_cut_chain = pipe_r[1].chain;
  assign o_cut_chain_distance = pipe_r[1].distance;
  assign o_cut_chain_firings = pipe_r[1].firings;
  assign o_cut_rp = rp_read;
  assign o_cut_now = pipe_r[1].now;
  assign o_cut_tag = {pipe_r[1].cmd, pipe_r[1].line};

  // Command in flight (lane F admits one at a time)
  fev_t cmd_ev_r;
  np_entry_t cmd_np_r;
  rp_ctx_t cmd_rp_r;
  tx_ctx_t cmd_tx_r;

  // An older sweep can age the NP line while the command waits, so the
  // command follows sweep updates of its line
  logic cmd_waiting_r;
  line_t cmd_line_r;

  // A visit that ages the line in the command's decide cycle is older than
  // the command, and lane F's view did not see it yet
  logic sweep_at_push;

  assign sweep_at_push = i_np_sweep.valid && (i_np_sweep.line == i_push_line);

  // Modify rate check. We register it to keep the compare off the write
  // path, which is safe because a command spends CUT_PATH_LAT cycles in the pipe.
  logic cmd_rate_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_waiting_r <= 1'b0;
    end else if (i_push && is_command(i_push_ev.kind)) begin
      cmd_waiting_r <= 1'b1;
    end else if (pipe_valid_r[WRITE_OFFSET] && pipe_r[WRITE_OFFSET].cmd) begin
      cmd_waiting_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push && is_command(i_push_ev.kind)) begin
      cmd_ev_r   <= i_push_ev;
      cmd_np_r   <= sweep_at_push ? i_np_sweep.entry : i_push_np;
      cmd_line_r <= i_push_line;
    end else if (cmd_waiting_r && i_np_sweep.valid && (i_np_sweep.line == cmd_line_r)) begin
      cmd_np_r <= i_np_sweep.entry;
    end
    cmd_rate_bad_r <= cmd_ev_r.arg.set_rate && ((cmd_ev_r.arg.rate < i_cfg.rate_min) ||
        (cmd_ev_r.arg.rate > i_cfg.rate_max));
    if (pipe_valid_r[1] && pipe_r[1].cmd) begin
      cmd_rp_r <= rp_read;
      cmd_tx_r <= i_tx_rdata;
    end
  end

  // Results
  pipe_t done;
  logic done_valid;
  logic cut_done;
  logic cmd_done;
  logic qp_valid;
  logic qp_busy;
  ctx_t stored;
  ctx_t caught;
  ctx_t result;
  np_entry_t np_result;
  cmd_err_e err;
  logic write_rp;
  logic write_tx;
  logic write_np;

  assign done = pipe_r[WRITE_OFFSET];
  assign done_valid = pipe_valid_r[WRITE_OFFSET];
  assign cut_done = done_valid && !done.cmd;
  assign cmd_done = done_valid && done.cmd;
  assign qp_valid = (cmd_tx_r.state != QP_INVALID);
  assign qp_busy = (cmd_tx_r.state == QP_BUSY) || (cmd_tx_r.state == QP_BUSY_DB);

  always_comb begin
    stored.np = cmd_np_r.line.np;
    stored.rp = cmd_rp_r;
    stored.tx = cmd_tx_r;
    caught = stored;
    caught.rp = i_cut_rp;
    result = caught;
    np_result = cmd_np_r;
    err = CMD_OK;
    write_rp = 1'b0;
    write_tx = 1'b0;
    write_np = 1'b0;
    o_tomb_ins_valid = 1'b0;

    case (cmd_ev_r.kind)
      FEV_CREATE: begin
        if (qp_valid) begin
          err = CMD_ERR_EXISTS;
        end else begin
          result.np.t_last_cnp = '0;
          result.np.np_stale = 1'b1;
          result.rp.rc = i_cfg.rate_init;
          result.rp.rt = i_cfg.rate_init;
          result.rp.alpha_cut = i_cfg.alpha_init;
          result.rp.t_stage = '0;
          result.rp.b_stage = '0;
          result.rp.byte_count = '0;
          result.rp.t_ref = cmd_ev_r.stamp.tick;
          result.tx.state = QP_IDLE;
          result.tx.incarnation = !cmd_tx_r.incarnation;
          result.tx.tc = cmd_ev_r.arg.tc;
          result.tx.t_next = cmd_ev_r.stamp;
          np_result.qp_valid = 1'b1;
          np_result.line.np = result.np;
          np_result.line.hold.t_cut = cmd_ev_r.stamp.tick;
          np_result.line.hold.cut_live = 1'b1;
          write_rp = 1'b1;
          write_tx = 1'b1;
          write_np = 1'b1;
        end
      end
      FEV_MODIFY: begin
        if (!qp_valid) begin
          err = CMD_ERR_INVAL;
          result = stored;
        end else if (cmd_rate_bad_r) begin
          err = CMD_ERR_ARG;
          result = stored;
        end else begin
          if (cmd_ev_r.arg.set_rate) begin
            result.rp.rc = cmd_ev_r.arg.rate;
            result.rp.rt = cmd_ev_r.arg.rate;
          end
          if (cmd_ev_r.arg.set_tc) result.tx.tc = cmd_ev_r.arg.tc;
          write_rp = 1'b1;
          write_tx = 1'b1;
        end
      end
      FEV_DESTROY: begin
        result = stored;
        if (!qp_valid) begin
          err = CMD_ERR_INVAL;
        end else if (qp_busy && i_tomb_full) begin
          err = CMD_ERR_STATE;
        end else begin
          o_tomb_ins_valid = cmd_done && qp_busy;
          result.tx.state = QP_INVALID;
          np_result.qp_valid = 1'b0;
          write_tx = 1'b1;
          write_np = 1'b1;
        end
      end
      default: begin
        if (!qp_valid) begin
          err = CMD_ERR_INVAL;
          result = stored;
        end
      end
    endcase
  end

  // Write-back
  assign o_rp_we = cut_done || (cmd_done && write_rp);
  assign o_rp_wline = done.line;
  assign o_rp_wdata = done.cmd ? result.rp : i_cut_rp;
  assign o_tx_we = cmd_done && write_tx;
  assign o_tx_wline = done.line;
  assign o_tx_wdata = result.tx;

  always_comb begin
    o_np_write.valid = cmd_done && write_np;
    o_np_write.line  = done.line;
    o_np_write.entry = np_result;
  end

  assign o_tomb_ins_qpn  = cmd_ev_r.qpn;
  assign o_tomb_ins_inc  = cmd_tx_r.incarnation;
  assign o_cmd_rsp_valid = cmd_done;
  assign o_cmd_rsp.err   = err;
  assign o_cmd_rsp.ctx   = result;

  // Pipe views
  always_comb begin
    for (int stage = 1; stage <= WRITE_OFFSET; stage++) begin
      o_pipe_line_views[stage-1] =
          line_view(pipe_valid_r[stage], pipe_r[stage].line, 1'b1, pipe_r[stage].cmd);
    end
  end

  // Own RP writes of the last cycles, youngest first
  logic [CUT_WRITTEN_VIEWS-1:0] written_valid_r;
  logic [CUT_WRITTEN_VIEWS-1:0] written_cmd_r;
  line_t [CUT_WRITTEN_VIEWS-1:0] written_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_valid_r <= '0;
    end else begin
      written_valid_r <= {written_valid_r[CUT_WRITTEN_VIEWS-2:0], o_rp_we};
    end
  end

  always_ff @(posedge i_clk) begin
    written_cmd_r  <= {written_cmd_r[CUT_WRITTEN_VIEWS-2:0], done.cmd};
    written_line_r <= {written_line_r[CUT_WRITTEN_VIEWS-2:0], done.line};
  end

  always_comb begin
    for (int age = 0; age < CUT_WRITTEN_VIEWS; age++) begin
      o_written_views[age] = line_view(written_valid_r[age], written_line_r[age], 1'b1,
                                       written_cmd_r[age]);
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cfg, cmd_ev_r.seq, done.now, done.chain, done.take_result, done.distance, done.firings};

`ifndef SYNTHESIS
  // Fixed latency of the plug-in
  a_cut_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_valid == done_valid)
  else $error("gv_rp_cut result out of step");

  a_cut_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> i_cut_tag == {done.cmd, done.line});

  // The read in the cycle of a main slot write to the line would miss that
  // word, and commands wait for the main slot's TX write anyway. A cut may
  // miss a soft word.
  a_no_read_beside_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> !(i_main_rp_we && (head_cmd || !i_main_rp_wsoft) && (i_main_rp_wline == head_line)))
  else $error("cut issued beside a main slot write to its line");

  a_forward_cut_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_valid_r[1] && forward |-> !pipe_r[1].cmd);

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_free != '0)
  else $error("cut queue overflow");

  logic command_queued;
  always_comb begin
    command_queued = 1'b0;
    for (int slot = 0; slot < VIEWS; slot++) begin
      if (o_queue_line_views[slot].valid && o_queue_line_views[slot].tx_pending) begin
        command_queued = 1'b1;
      end
    end
  end

  // Lane F admits one command at a time
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && is_command(
      i_push_ev.kind
  ) |-> !command_queued);

  // A chained cut follows the youngest issued entry of its line, a cut, and
  // its firing count matches the two stamps
  logic chain_found;
  logic chain_firings_match;
  logic [19:0] firings_low;
  logic [19:0] firings_high;
  always_comb begin
    chain_found = head_take ? (head_since == since_t'(FORWARD_DISTANCE))
        : (head_since >= since_t'(1)) && (head_since <= since_t'(CHAIN_DISTANCE_MAX));
    for (int stage = 1; stage <= FORWARD_DISTANCE; stage++) begin
      if (stage < int'(head_since) && pipe_valid_r[stage] && (pipe_r[stage].line == head_line)) begin
        chain_found = 1'b0;
      end
      if ((stage == int'(head_since))
          && !(pipe_valid_r[stage] && (pipe_r[stage].line == head_line) && !pipe_r[stage].cmd)) begin
        chain_found = 1'b0;
      end
    end
    firings_low = 20'(head_firings) * 20'(i_cfg.timer);
    firings_high = firings_low + 20'(i_cfg.timer);
    chain_firings_match = 1'b0;
    for (int stage = 1; stage <= CHAIN_DISTANCE_MAX; stage++) begin
      if (stage == int'(head_since)) begin
        chain_firings_match = (20'(tick_age(head_tick, pipe_r[stage].now)) >= firings_low) &&
            (20'(tick_age(head_tick, pipe_r[stage].now)) < firings_high);
      end
    end
  end

  a_chain_predecessor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_chain |-> chain_found)
  else $error("cut of line %0h chained on an entry that is not its predecessor", head_line);

  a_chain_firings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && head_chain |-> chain_firings_match)
  else $error("cut of line %0h chained with a firing count its stamps do not give", head_line);

  // The late mark names the youngest entry of its line in the pipe, a cut in
  // the multiply stage, with the firings of the two stamps
  logic late_found;
  logic late_firings_match;
  line_t late_line;
  tick_t late_tick;
  logic [19:0] late_age;
  always_comb begin
    late_line = '0;
    late_tick = '0;
    for (int slot = 0; slot < LOOKAHEAD; slot++) begin
      if (window_last[slot]) begin
        late_line = late_line | window_line[slot];
        late_tick = late_tick | window_tick[slot];
      end
    end
    late_found = pipe_valid_r[CHAIN_DISTANCE_MAX] && !pipe_r[CHAIN_DISTANCE_MAX].cmd
        && (pipe_r[CHAIN_DISTANCE_MAX].line == late_line);
    for (int stage = 1; stage < CHAIN_DISTANCE_MAX; stage++) begin
      if (pipe_valid_r[stage] && (pipe_r[stage].line == late_line)) late_found = 1'b0;
    end
    late_age = 20'(tick_age(late_tick, pipe_r[CHAIN_DISTANCE_MAX].now));
    late_firings_match = (late_age >= 20'(o_late_firings) * 20'(i_cfg.timer))
        && (late_age < (20'(o_late_firings) + 20'd1) * 20'(i_cfg.timer));
  end

  a_chain_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_late_mark |-> late_found && late_firings_match)
  else $error("late mark for line %0h without its predecessor in the multiply stage", late_line);

  // A cut chained at the longest distance is the one marked in this cycle
  a_chain_late_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && head_chain && (head_since == since_t'(CHAIN_DISTANCE_MAX)) |->
      o_late_mark && (o_late_firings == head_firings));

  // Only a chained cut of at most one firing issues right behind its line
  a_chain_adjacent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && pipe_valid_r[1] && (pipe_r[1].line == head_line) |->
      head_chain && (head_since == since_t'(1)) && (head_firings <= firings_t'(1)));

  a_one_chain_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(window_chain & window_take)));

  a_result_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_valid_r[1] && pipe_r[1].take_result |-> !forward && !pipe_r[1].cmd);

  a_chain_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_valid_r[1] && pipe_r[1].chain |-> !forward);

  // Only the window issues, and its entries lead their QPs (gv_cut_queue)
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> $onehot(picked) && |(ready & picked));

  a_one_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(window_last));

  // Window entries are distinct events, so the age order is total
  for (genvar first = 0; first < LOOKAHEAD; first++) begin : g_age
    for (genvar second = first + 1; second < LOOKAHEAD; second++) begin : g_pair
      a_age_total :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          window_valid[first] && window_valid[second] |-> older[first][second] != older[second][first]);
    end
  end

  // The lane F copy of the validity matches the TX state
  a_np_valid_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_done |-> cmd_np_r.qp_valid == qp_valid)
  else $error("NP validity of QPN %0h disagrees with its state", cmd_ev_r.qpn);

  // Only created QPs have a valid state; a cut never reaches an invalid one
  a_rate_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_done |-> (i_cut_rp.rc >= i_cfg.rate_min) && (i_cut_rp.rc <= i_cut_rp.rt)
      && (i_cut_rp.rt <= i_cfg.rate_max))
  else $error("cut result breaks the rate bounds");

  a_modify_rate_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_done && (cmd_ev_r.kind == FEV_MODIFY) && cmd_ev_r.arg.set_rate && write_rp |->
      (result.rp.rc >= i_cfg.rate_min) && (result.rp.rt <= i_cfg.rate_max))
  else $error("modify of QPN %0h leaves its rate out of bounds", cmd_ev_r.qpn);
`endif

endmodule
