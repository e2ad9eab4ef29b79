// Queue-pair command sequencer. It takes one command at a time from the
// register file, which holds the opcode, QPN and arguments until the done
// pulse, checks the QPN range itself, and issues create, modify, destroy and
// read to lane F as ordered events. A create waits
// until no tombstone holds its QPN, and a CMD_ERR_STATE answer from lane F is
// retried after a short back-off. Scrub goes to the miss unit instead.
module gv_cmd
  import gv_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input cfg_t   i_cfg,
    input stamp_t i_stamp,
    input seq_t   i_seq,
    input logic   i_fatal,

    // Register file side
    input  logic           i_cmd_start,
    input  logic     [2:0] i_cmd_op,
    input  qpn_t           i_cmd_qpn,
    input  cmd_arg_t       i_cmd_arg,
    output logic           o_cmd_busy,
    output logic           o_cmd_done,
    output cmd_err_e       o_cmd_err,
    output ctx_t           o_cmd_ctx,
    output logic           o_ctx_valid,
    output stamp_t         o_cmd_stamp,
    output logic           o_qp_valid_any,

    // Lane F
    output logic     o_fev_valid,
    input  logic     i_fev_ready,
    output fev_t     o_fev,
    input  logic     i_rsp_valid,
    input  cmd_rsp_t i_rsp,

    // Tombstone query for create
    output qpn_t o_tomb_qpn,
    input  logic i_tomb_hit,

    // Scrub
    output logic o_scrub_req,
    output logic o_scrub_start,
    input  logic i_scrub_done,
    input  logic i_scrub_err
);

  // Command codes as written to the CMD register
  localparam logic [2:0] OP_CREATE = 3'd1;
  localparam logic [2:0] OP_MODIFY = 3'd2;
  localparam logic [2:0] OP_DESTROY = 3'd3;
  localparam logic [2:0] OP_READ = 3'd4;
  localparam logic [2:0] OP_SCRUB = 3'd5;

  localparam int RETRY_CYCLES = 8;
  localparam int RETRY_W = ceil_log2(RETRY_CYCLES);
  localparam int COUNT_W = QPN_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_CHECK = 3'd1,
    ST_TOMB  = 3'd2,
    ST_ISSUE = 3'd3,
    ST_WAIT  = 3'd4,
    ST_RETRY = 3'd5,
    ST_SCRUB = 3'd6
  } state_e;

  state_e state_r;
  state_e state;
  state_e state_nxt;
  logic [RETRY_W-1:0] retry_r;
  logic [RETRY_W-1:0] retry_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic done_r;
  logic done;
  logic done_nxt;
  cmd_err_e err_r;
  cmd_err_e err;
  cmd_err_e err_nxt;
  ctx_t ctx_r;
  logic ctx_load;
  logic ctx_valid_r;
  stamp_t stamp_r;
  stamp_t stamp_prev_r;
  stamp_t stamp;
  logic taken_r;

  logic op_known;
  logic out_of_range;
  logic scrub_blocked;
  logic finish;
  cmd_err_e finish_err;
  fev_kind_e kind;

  // Local checks
  assign op_known = (i_cmd_op >= OP_CREATE) && (i_cmd_op <= OP_SCRUB);
  assign out_of_range = {1'b0, i_cmd_qpn} >= i_cfg.qp_count;
  assign scrub_blocked = i_cfg.enable || (count_r != '0);

  // Handshake with lane F. Its ready arrives late in the cycle, so the
  // sequencer's flops take the outcome of ST_ISSUE as if the event had not
  // been taken, and one flop records the handshake and overrides them in the
  // next cycle. The error is still the CMD_OK of the start in ST_ISSUE.
  assign state = taken_r ? ST_WAIT : state_r;
  assign done = done_r && !taken_r;
  assign err = taken_r ? CMD_OK : err_r;

  // Sequencer
  always_comb begin
    state_nxt = state;
    retry_nxt = retry_r;
    count_nxt = count_r;
    done_nxt = 1'b0;
    err_nxt = err;
    finish = 1'b0;
    finish_err = CMD_OK;
    ctx_load = 1'b0;

    case (state)
      ST_IDLE: begin
        if (i_cmd_start) begin
          state_nxt = ST_CHECK;
          err_nxt   = CMD_OK;
        end
      end

      ST_CHECK: begin
        if (i_fatal) begin
          finish = 1'b1;
          finish_err = CMD_ERR_FATAL;
        end else if (!op_known) begin
          finish = 1'b1;
          finish_err = CMD_ERR_ARG;
        end else if (i_cmd_op == OP_SCRUB) begin
          if (scrub_blocked) begin
            finish = 1'b1;
            finish_err = CMD_ERR_STATE;
          end else begin
            state_nxt = ST_SCRUB;
          end
        end else if (out_of_range) begin
          finish = 1'b1;
          finish_err = CMD_ERR_RANGE;
        end else if (i_cmd_op == OP_CREATE) begin
          state_nxt = ST_TOMB;
        end else begin
          state_nxt = ST_ISSUE;
        end
      end

      // The tombstone answer is registered through this state, so lane F never
      // sees a valid that depends on the tombstone match in the same cycle.
      ST_TOMB: begin
        if (i_fatal) begin
          finish = 1'b1;
          finish_err = CMD_ERR_FATAL;
        end else if (!i_tomb_hit) begin
          state_nxt = ST_ISSUE;
        end
      end

      // A fatal error withdraws an unaccepted command because lane F stops
      // taking events and would otherwise leave the command busy until reset.
      ST_ISSUE: begin
        if (i_fatal) begin
          finish = 1'b1;
          finish_err = CMD_ERR_FATAL;
        end
      end

      ST_WAIT: begin
        if (i_rsp_valid) begin
          if (i_rsp.err == CMD_ERR_STATE) begin
            state_nxt = ST_RETRY;
            retry_nxt = RETRY_W'(RETRY_CYCLES - 1);
          end else begin
            finish = 1'b1;
            finish_err = i_rsp.err;
            ctx_load = (i_cmd_op == OP_READ);
            if ((i_cmd_op == OP_CREATE) && (i_rsp.err == CMD_OK) && (count_r != '1)) begin
              count_nxt = count_r + 1'b1;
            end
            if ((i_cmd_op == OP_DESTROY) && (i_rsp.err == CMD_OK) && (count_r != '0)) begin
              count_nxt = count_r - 1'b1;
            end
          end
        end else if (i_fatal) begin
          finish = 1'b1;
          finish_err = CMD_ERR_FATAL;
        end
      end

      ST_RETRY: begin
        if (i_fatal) begin
          finish = 1'b1;
          finish_err = CMD_ERR_FATAL;
        end else if (retry_r == '0) begin
          state_nxt = (i_cmd_op == OP_CREATE) ? ST_TOMB : ST_ISSUE;
        end else begin
          retry_nxt = retry_r - 1'b1;
        end
      end

      ST_SCRUB: begin
        if (i_scrub_done) begin
          finish = 1'b1;
          finish_err = i_scrub_err ? CMD_ERR_FATAL : CMD_OK;
        end else if (i_fatal) begin
          finish = 1'b1;
          finish_err = CMD_ERR_FATAL;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (finish) begin
      state_nxt = ST_IDLE;
      done_nxt  = 1'b1;
      err_nxt   = finish_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      retry_r <= '0;
      count_r <= '0;
      done_r  <= 1'b0;
      err_r   <= CMD_OK;
      taken_r <= 1'b0;
      stamp_r <= '0;
    end else begin
      state_r <= state_nxt;
      retry_r <= retry_nxt;
      count_r <= count_nxt;
      done_r  <= done_nxt;
      err_r   <= err_nxt;
      taken_r <= o_fev_valid && i_fev_ready;
      stamp_r <= stamp;
    end
  end

  // Context of the last read. The data flops are not reset, and the register file reads zero
  // until the first read has stored a context.
  always_ff @(posedge i_clk) begin
    if (ctx_load) ctx_r <= i_rsp.ctx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= 1'b0;
    end else if (ctx_load) begin
      ctx_valid_r <= 1'b1;
    end
  end

  // Command stamp. The stamp of every cycle is kept for one cycle and becomes
  // the command's stamp if lane F took the event in that cycle.
  always_ff @(posedge i_clk) begin
    stamp_prev_r <= i_stamp;
  end

  assign stamp = taken_r ? stamp_prev_r : stamp_r;

  // Event to lane F, stamped in the cycle it is taken
  always_comb begin
    case (i_cmd_op)
      OP_CREATE: kind = FEV_CREATE;
      OP_MODIFY: kind = FEV_MODIFY;
      OP_DESTROY: kind = FEV_DESTROY;
      default: kind = FEV_READ;
    endcase
  end

  always_comb begin
    o_fev = '0;
    o_fev.kind = kind;
    o_fev.qpn = i_cmd_qpn;
    o_fev.stamp = i_stamp;
    o_fev.seq = i_seq;
    o_fev.arg = i_cmd_arg;
  end

  assign o_fev_valid = (state == ST_ISSUE);
  assign o_tomb_qpn  = i_cmd_qpn;
  assign o_scrub_req = (state == ST_SCRUB);

  // The request holds until done, and the write-back unit takes a single start pulse
  logic scrub_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_req_r <= 1'b0;
    end else begin
      scrub_req_r <= o_scrub_req;
    end
  end

  assign o_scrub_start = o_scrub_req && !scrub_req_r;

  // Status to the register file
  assign o_cmd_busy = (state != ST_IDLE);
  assign o_cmd_done = done;
  assign o_cmd_err = err;
  assign o_cmd_ctx = ctx_r;
  assign o_ctx_valid = ctx_valid_r;
  assign o_cmd_stamp = stamp;
  assign o_qp_valid_any = (count_r != '0);

  // Only the range and enable fields are used here
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

`ifndef SYNTHESIS
  logic checked_q;
  logic fev_wait_q;
  logic result_q;
  logic [COUNT_W-1:0] count_q;
  logic [$bits(fev_kind_e)+QPN_W+$bits(cmd_arg_t)-1:0] fev_fixed;
  logic [$bits(fev_kind_e)+QPN_W+$bits(cmd_arg_t)-1:0] fev_fixed_q;

  assign fev_fixed = {o_fev.kind, o_fev.qpn, o_fev.arg};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q  <= 1'b0;
      fev_wait_q <= 1'b0;
      result_q   <= 1'b0;
    end else begin
      checked_q  <= 1'b1;
      fev_wait_q <= o_fev_valid && !i_fev_ready && !i_fatal;
      result_q   <= i_rsp_valid && (state == ST_WAIT);
    end
    count_q <= count_r;
    fev_fixed_q <= fev_fixed;
  end

  // Register file side
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_start |-> !o_cmd_busy);
  a_start_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cmd_start |-> (i_cmd_op >= OP_CREATE) && (i_cmd_op <= OP_SCRUB));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_busy |-> $stable(
      {i_cmd_op, i_cmd_qpn, i_cmd_arg}
  ));
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |-> !o_cmd_busy);

  // Lane F handshake. The stamp follows the timebase until the event is taken.
  a_fev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fev_wait_q |-> o_fev_valid && (fev_fixed == fev_fixed_q));
  a_fev_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fev_valid |-> {1'b0, o_fev.qpn} < i_cfg.qp_count);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rsp_valid |-> (state == ST_WAIT) || i_fatal);

  // The back-off of a retry counts down one a cycle
  a_retry_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state == ST_RETRY) && (retry_r != '0) && !i_fatal |=>
                   retry_r == $past(
      retry_r
  ) - 1'b1);

  // No error is set before the issue
  a_issue_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state == ST_ISSUE) |-> (err == CMD_OK));

  // A tombstone cannot appear between the query and the create
  a_create_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fev_valid && (o_fev.kind == FEV_CREATE) |-> !i_tomb_hit);

  // Scrub
  a_scrub_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub_done |-> o_scrub_req);
  a_scrub_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scrub_req |-> count_r == '0);

  // Valid-QP count moves only on a command result
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   checked_q && (count_r != count_q) |-> result_q);
`endif

endmodule
