// Event counters of the register file. The 32-bit values live in a small RAM and every counter
// has a short delta register in flops that collects its events. One read-modify-write engine
// adds a delta to its RAM word every cycle, visiting the counters in turn. An APB read of a
// counter takes the engine in its setup cycle, so the sum it writes back is also the read value.
module gv_reg_counters
  import gv_pkg::*;
#(
    parameter  int                                CNT_SRC   = 4,
    localparam int                                CNT_COUNT = $bits(cnt_ev_t),
    parameter  logic [CNT_SRC-1:0][CNT_COUNT-1:0] CNT_USED  = '1,
    localparam int                                INDEX_W   = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input cnt_ev_t i_cnt_ev[CNT_SRC],

    // Read asked for in the APB setup cycle, value in the next cycle
    input  logic               i_read,
    input  logic [INDEX_W-1:0] i_read_index,
    output logic [       31:0] o_read_value
);

  localparam int COUNT_W = 32;
  localparam int DEPTH = 1 << INDEX_W;
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(CNT_COUNT - 1);

  // An APB transfer takes at least three cycles, so the engine reaches every counter within
  // 3/2 of a round. A delta must hold the events of that gap.
  localparam int GAP = (3 * CNT_COUNT + 1) / 2 + 2;
  localparam int INC_W = ceil_log2(CNT_SRC + 1);
  localparam int DELTA_W = ceil_log2(CNT_SRC * GAP + 1);

  function automatic int sources_of(int index);
    int sources;
    sources = 0;
    for (int source = 0; source < CNT_SRC; source++) begin
      sources += int'(CNT_USED[source][CNT_COUNT-1-index]);
    end
    return sources;
  endfunction

  // Strobes, registered at the input
  cnt_ev_t [CNT_SRC-1:0] cnt_ev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_ev_r <= '0;
    end else begin
      for (int source = 0; source < CNT_SRC; source++) begin
        cnt_ev_r[source] <= i_cnt_ev[source] & CNT_USED[source];
      end
    end
  end

  // Events per counter this cycle. Counter k is bit CNT_COUNT-1-k of cnt_ev_t.
  logic [CNT_COUNT-1:0][INC_W-1:0] inc;

  always_comb begin
    for (int index = 0; index < CNT_COUNT; index++) begin
      inc[index] = '0;
      for (int source = 0; source < CNT_SRC; source++) begin
        inc[index] = inc[index] + INC_W'(cnt_ev_r[source][CNT_COUNT-1-index]);
      end
    end
  end

  // Pick: the APB read, or the next counter in turn
  logic [INDEX_W-1:0] turn_r;
  logic [INDEX_W-1:0] pick;
  logic [CNT_COUNT-1:0][DELTA_W-1:0] delta_r;
  logic [DELTA_W-1:0] take;

  assign pick = i_read ? i_read_index : turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (!i_read) begin
      turn_r <= (turn_r == INDEX_LAST) ? '0 : turn_r + 1'b1;
    end
  end

  // The picked delta leaves with this cycle's events, and its register starts again from zero
  logic [DELTA_W-1:0] picked_delta;
  logic [  INC_W-1:0] picked_inc;

  always_comb begin
    picked_delta = '0;
    picked_inc   = '0;
    for (int index = 0; index < CNT_COUNT; index++) begin
      if (pick == INDEX_W'(index)) begin
        picked_delta = picked_delta | delta_r[index];
        picked_inc   = picked_inc | inc[index];
      end
    end
  end

  assign take = picked_delta + DELTA_W'(picked_inc);

  for (genvar index = 0; index < CNT_COUNT; index++) begin : g_delta
    localparam int SOURCES = sources_of(index);
    localparam int WIDTH = (SOURCES == 0) ? 1 : ceil_log2(SOURCES * GAP + 1);

    logic [WIDTH-1:0] delta;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || (SOURCES == 0)) begin
        delta <= '0;
      end else if (pick == INDEX_W'(index)) begin
        delta <= '0;
      end else begin
        delta <= delta + WIDTH'(inc[index]);
      end
    end

    assign delta_r[index] = DELTA_W'(delta);
  end

  // RAM read in the pick cycle
  logic [COUNT_W-1:0] ram_rdata;
  logic [INDEX_W-1:0] add_index_r;
  logic [INDEX_W-1:0] write_index_r;
  logic [DELTA_W-1:0] take_r;

  always_ff @(posedge i_clk) begin
    add_index_r   <= pick;
    write_index_r <= add_index_r;
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= take;
    end
  end

  // Add and write back. The word written in the pick cycle is not in the RAM's answer, so a
  // counter picked twice in a row takes the previous sum instead. A word never written since
  // reset counts as zero.
  logic [CNT_COUNT-1:0] written_r;
  logic [COUNT_W-1:0] sum;
  logic [COUNT_W-1:0] sum_r;
  logic [COUNT_W-1:0] base;
  logic again;

  logic written;

  assign again = (add_index_r == write_index_r);

  always_comb begin
    written = 1'b0;
    for (int index = 0; index < CNT_COUNT; index++) begin
      written = written | (written_r[index] && (add_index_r == INDEX_W'(index)));
    end
  end

  always_comb begin
    if (again) begin
      base = sum_r;
    end else if (written) begin
      base = ram_rdata;
    end else begin
      base = '0;
    end
  end

  assign sum = base + COUNT_W'(take_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      sum_r <= '0;
    end else begin
      for (int index = 0; index < CNT_COUNT; index++) begin
        if (add_index_r == INDEX_W'(index)) written_r[index] <= 1'b1;
      end
      sum_r <= sum;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(COUNT_W),
      .DEPTH(DEPTH)
  ) u_values (
      .i_clk  (i_clk),
      .i_we   (i_rst_n),
      .i_waddr(add_index_r),
      .i_wdata(sum),
      .i_re   (1'b1),
      .i_raddr(pick),
      .o_rdata(ram_rdata)
  );

  assign o_read_value = sum;

`ifndef SYNTHESIS
  logic checked_q;
  logic read_q;
  logic [INDEX_W-1:0] read_index_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
      read_q <= i_read;
    end
    read_index_q <= i_read_index;
  end

  // A source raises only the strobes it is declared with
  for (genvar source = 0; source < CNT_SRC; source++) begin : g_source_used
    a_source_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_cnt_ev[source] & ~CNT_USED[source]) == '0);
  end

  // Reads stay in range and come at most every third cycle, which the delta widths rely on
  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> i_read_index <= INDEX_LAST);
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |=> !i_read ##1 !i_read);
  a_turn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_r <= INDEX_LAST);

  // The read value is the counter asked for
  a_read_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   checked_q && read_q |-> add_index_r == read_index_q);

  // No delta wraps
  for (genvar index = 0; index < CNT_COUNT; index++) begin : g_delta_room
    a_delta_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (pick != INDEX_W'(index)) |->
                     32'(delta_r[index]) + 32'(inc[index]) < (32'(1) << $bits(
        g_delta[index].delta
    )));
  end
`endif

endmodule
