// Current alpha, decay^t(alpha), for the gain J in two dependent table reads.
// Decay maps every alpha to a smaller one, so the 1,024 values form a tree rooted
// at 0 and decay^t(alpha) is the ancestor t levels up. We split the tree into long
// paths with ladders and keep jump pointers for leaves only, so a query first finds
// the leaf below alpha (before t is known), then reads one jump and one ladder entry.
// The tables are rebuilt after reset and on every i_rebuild, with o_busy high.
module gv_alpha_decay
  import gv_pkg::*;
#(
    parameter int ROW_COPIES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Table build
    input  logic       i_rebuild,
    input  logic [3:0] i_gain,
    output logic       o_busy,

    // Query: alpha in the issue cycle, t two cycles later, result six cycles after issue
    input  logic    i_valid,
    input  alpha_t  i_alpha,
    input  tstage_t i_stage,
    output alpha_t  o_alpha,

    // Copies of the result for the cut's Booth rows, and the queried alpha beside them
    output alpha_t [ROW_COPIES-1:0] o_alpha_rows,
    output alpha_t                  o_alpha_cut
);

  localparam int NODES = 1 << ALPHA_W;
  localparam int LADDER_DEPTH = 2 * NODES;
  localparam int POS_W = ALPHA_W + 1;
  localparam int DIST_W = ALPHA_W + 1;
  localparam int LEVEL_W = 4;
  localparam int STEP_W = ALPHA_W + 1;
  localparam int BASE_W = ALPHA_W + 2;

  typedef struct packed {
    logic assigned;
    logic [POS_W-1:0] pos;
    alpha_t leaf;
    alpha_t height;
  } node_entry_t;

  typedef enum logic [1:0] {
    BUILD_IDLE  = 2'd0,
    BUILD_CLEAR = 2'd1,
    BUILD_WALK  = 2'd2
  } build_state_e;

  function automatic logic [LEVEL_W-1:0] floor_log2(logic [DIST_W-1:0] value);
    logic [LEVEL_W-1:0] level;
    level = '0;
    for (int bit_index = 1; bit_index < DIST_W; bit_index++) begin
      if (value[bit_index]) level = LEVEL_W'(bit_index);
    end
    return level;
  endfunction

  // Jump table row for level l and leaf number n: (l << (10 - J)) | n
  function automatic logic [POS_W-1:0] jump_addr(logic [LEVEL_W-1:0] level, alpha_t leaf,
                                                 logic [3:0] gain);
    return (POS_W'(level) << (4'(ALPHA_W) - gain)) | POS_W'(leaf);
  endfunction

  // Tables
  logic node_we;
  logic [ALPHA_W-1:0] node_waddr;
  node_entry_t node_wdata;
  logic node_re;
  logic [ALPHA_W-1:0] node_raddr;
  node_entry_t node_rdata;

  logic jump_en;
  logic jump_we;
  logic [POS_W-1:0] jump_addr_sel;
  logic [POS_W-1:0] jump_wdata;
  logic [POS_W-1:0] jump_rdata;

  logic ladder_en;
  logic ladder_we;
  logic [POS_W-1:0] ladder_addr_sel;
  alpha_t ladder_wdata;
  alpha_t ladder_rdata;

  gv_ram_1r1w #(
      .WIDTH($bits(node_entry_t)),
      .DEPTH(NODES)
  ) u_node_table (
      .i_clk  (i_clk),
      .i_we   (node_we),
      .i_waddr(node_waddr),
      .i_wdata(node_wdata),
      .i_re   (node_re),
      .i_raddr(node_raddr),
      .o_rdata(node_rdata)
  );

  gv_ram_1rw #(
      .WIDTH(POS_W),
      .DEPTH(LADDER_DEPTH)
  ) u_jump_table (
      .i_clk  (i_clk),
      .i_en   (jump_en),
      .i_we   (jump_we),
      .i_addr (jump_addr_sel),
      .i_wdata(jump_wdata),
      .o_rdata(jump_rdata)
  );

  gv_ram_1rw #(
      .WIDTH(ALPHA_W),
      .DEPTH(LADDER_DEPTH)
  ) u_ladder (
      .i_clk  (i_clk),
      .i_en   (ladder_en),
      .i_we   (ladder_we),
      .i_addr (ladder_addr_sel),
      .i_wdata(ladder_wdata),
      .o_rdata(ladder_rdata)
  );

  // ---------------------------------------------------------------------------
  // Build

  build_state_e state_r;
  build_state_e state_nxt;
  logic pending_r;
  logic [3:0] gain_r;
  logic [3:0] gain_nxt;
  alpha_t leaf_r;
  alpha_t leaf_nxt;
  alpha_t node_r;
  alpha_t node_nxt;
  alpha_t prev_r;
  alpha_t prev_nxt;
  alpha_t prev2_r;
  alpha_t prev2_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic found_r;
  logic found_nxt;
  logic [STEP_W-1:0] length_r;
  logic [STEP_W-1:0] length_nxt;
  logic [BASE_W-1:0] base_r;
  logic [BASE_W-1:0] base_nxt;
  logic first_r;
  logic first_nxt;
  logic [LEVEL_W-1:0] top_level_r;
  logic [LEVEL_W-1:0] top_level_nxt;

  logic jump_we_r;
  logic [POS_W-1:0] jump_waddr_r;
  logic [POS_W-1:0] jump_wdata_r;
  logic ladder_we_r;
  logic [POS_W-1:0] ladder_waddr_r;
  alpha_t ladder_wdata_r;

  logic start;
  alpha_t last_leaf;
  logic [STEP_W-1:0] done_step;
  logic [STEP_W-1:0] ladder_end;
  logic ladder_write;
  logic [STEP_W-1:0] jump_end;
  logic walk_done;
  logic reached_root;
  logic found_now;
  logic [STEP_W-1:0] length_now;
  logic on_path;
  logic done_pow2;
  logic [LEVEL_W-1:0] done_level;
  logic jump_write;
  logic [POS_W-1:0] node_pos;

  assign start = pending_r || i_rebuild;

  // Leaves are the values above decay(1023): nothing decays onto them
  assign last_leaf = alpha_decay_step(alpha_t'(ALPHA_MAX), gain_r) + 1'b1;

  // Node j - 1 comes back from the node table in walk step j, and its ladder entry is at
  // base + j - 1
  assign done_step = step_r - 1'b1;
  assign node_pos = POS_W'(base_r) + POS_W'(done_step);
  assign reached_root = (prev_r == '0) && !node_rdata.assigned;
  assign on_path = (step_r != '0) && !found_r && !node_rdata.assigned;
  assign found_now = found_r || ((step_r != '0) && (node_rdata.assigned || reached_root));
  always_comb begin
    length_now = length_r;
    if (!found_r && (step_r != '0)) begin
      if (node_rdata.assigned) length_now = done_step;
      else if (reached_root) length_now = step_r;
    end
  end

  // Jump pointer of level l is written when step 2^l comes back. A leaf less
  // than 2^l deep points at the root. The rest of its query is below 2^l, at most
  // the depth of alpha 1023, so the read stays in the zeros above the root.
  assign done_pow2 = (step_r > STEP_W'(1)) && ((done_step & (done_step - 1'b1)) == '0);
  assign done_level = floor_log2(DIST_W'(done_step));
  assign jump_write = done_pow2 && (first_r ? !found_r : (done_level <= top_level_r));

  // Ladder entry j - 2 is written in step j, when the path is known to reach past
  // it. A ladder holds 2L - 2 entries: a query from offset j of a path stays
  // below 2j, and a lone leaf is never a query's ancestor.
  assign ladder_end = (length_now << 1) - 1'b1;
  assign ladder_write = (step_r >= STEP_W'(2)) && (!found_now || (step_r <= ladder_end));

  // A walk ends once its ladder and its top jump are written
  assign jump_end = (STEP_W'(1) << top_level_nxt) + 1'b1;
  assign walk_done = found_now && (step_r >= ladder_end) && (step_r >= jump_end);

  always_comb begin
    state_nxt = state_r;
    gain_nxt = gain_r;
    leaf_nxt = leaf_r;
    node_nxt = node_r;
    prev_nxt = prev_r;
    prev2_nxt = prev2_r;
    step_nxt = step_r;
    found_nxt = found_r;
    length_nxt = length_r;
    base_nxt = base_r;
    first_nxt = first_r;
    top_level_nxt = top_level_r;

    // The root ends the first walk, which sets the deepest jump level
    if ((state_r == BUILD_WALK) && first_r && !found_r && (step_r != '0) && reached_root) begin
      top_level_nxt = floor_log2(DIST_W'(done_step));
    end

    case (state_r)
      BUILD_CLEAR: begin
        node_nxt = node_r + 1'b1;
        if (node_r == alpha_t'(ALPHA_MAX)) begin
          state_nxt = BUILD_WALK;
          leaf_nxt = alpha_t'(ALPHA_MAX);
          node_nxt = alpha_t'(ALPHA_MAX);
          step_nxt = '0;
          found_nxt = 1'b0;
          length_nxt = '0;
          base_nxt = '0;
          first_nxt = 1'b1;
          top_level_nxt = '0;
        end
      end
      BUILD_WALK: begin
        prev2_nxt  = prev_r;
        prev_nxt   = node_r;
        node_nxt   = alpha_decay_step(node_r, gain_r);
        step_nxt   = step_r + 1'b1;
        found_nxt  = found_now;
        length_nxt = length_now;
        if (walk_done) begin
          base_nxt   = base_r + BASE_W'(ladder_end) - 1'b1;
          first_nxt  = 1'b0;
          step_nxt   = '0;
          found_nxt  = 1'b0;
          length_nxt = '0;
          if (leaf_r == last_leaf) begin
            state_nxt = BUILD_IDLE;
          end else begin
            leaf_nxt = leaf_r - 1'b1;
            node_nxt = leaf_r - 1'b1;
          end
        end
      end
      default: ;
    endcase

    if (start) begin
      state_nxt = BUILD_CLEAR;
      gain_nxt  = i_gain;
      node_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BUILD_IDLE;
      pending_r <= 1'b1;
      gain_r <= '0;
      leaf_r <= '0;
      node_r <= '0;
      prev_r <= '0;
      prev2_r <= '0;
      step_r <= '0;
      found_r <= 1'b0;
      length_r <= '0;
      base_r <= '0;
      first_r <= 1'b0;
      top_level_r <= '0;
    end else begin
      state_r <= state_nxt;
      pending_r <= 1'b0;
      gain_r <= gain_nxt;
      leaf_r <= leaf_nxt;
      node_r <= node_nxt;
      prev_r <= prev_nxt;
      prev2_r <= prev2_nxt;
      step_r <= step_nxt;
      found_r <= found_nxt;
      length_r <= length_nxt;
      base_r <= base_nxt;
      first_r <= first_nxt;
      top_level_r <= top_level_nxt;
    end
  end

  assign o_busy = (state_r != BUILD_IDLE) || pending_r || jump_we_r || ladder_we_r;

  // ---------------------------------------------------------------------------
  // Query pipeline

  logic [3:0] query_r;
  alpha_t q1_alpha_r;
  alpha_t q2_alpha_r;
  alpha_t q3_alpha_r;
  alpha_t q4_alpha_r;
  alpha_t q2_leaf_r;
  alpha_t q2_height_r;
  logic [DIST_W-1:0] q3_dist_r;
  logic q3_fresh_r;
  alpha_t q3_leaf_r;
  logic [DIST_W-1:0] q4_rest_r;
  logic q4_fresh_r;
  logic q4_zero_r;
  logic q5_fresh_r;
  logic q5_zero_r;
  alpha_t q5_alpha_r;
  alpha_t alpha_nxt;
  alpha_t alpha_r;
  alpha_t [ROW_COPIES-1:0] alpha_rows_r;
  alpha_t alpha_cut_r;

  logic [LEVEL_W-1:0] q3_level;
  logic q3_above;
  logic q3_read;
  logic q4_read;
  logic [POS_W-1:0] q4_ladder_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_r <= '0;
    end else begin
      query_r <= {query_r[2:0], i_valid};
    end
  end

  // Q1: leaf and height of alpha's path
  always_ff @(posedge i_clk) begin
    q1_alpha_r  <= i_alpha;
    q2_alpha_r  <= q1_alpha_r;
    q2_leaf_r   <= node_rdata.leaf;
    q2_height_r <= node_rdata.height;
  end

  // Q2: distance from the leaf, d = t + height
  always_ff @(posedge i_clk) begin
    q3_alpha_r <= q2_alpha_r;
    q3_dist_r  <= DIST_W'(i_stage) + DIST_W'(q2_height_r);
    q3_fresh_r <= (i_stage == '0);
    q3_leaf_r  <= q2_leaf_r;
  end

  // Q3: jump 2^l up from the leaf, l = floor(log2 d)
  assign q3_level = floor_log2(q3_dist_r);
  assign q3_above = (q3_level > top_level_r);
  assign q3_read  = query_r[2] && !q3_fresh_r && !q3_above;

  always_ff @(posedge i_clk) begin
    q4_alpha_r <= q3_alpha_r;
    // Clearing the leading one subtracts 2^l
    q4_rest_r  <= q3_dist_r ^ (DIST_W'(1) << q3_level);
    q4_fresh_r <= q3_fresh_r;
    q4_zero_r  <= q3_above;
  end

  // Q4: walk the rest of the way on the ladder
  assign q4_read = query_r[3] && !q4_fresh_r && !q4_zero_r;
  assign q4_ladder_addr = jump_rdata + POS_W'(q4_rest_r);

  always_ff @(posedge i_clk) begin
    q5_alpha_r <= q4_alpha_r;
    q5_fresh_r <= q4_fresh_r;
    q5_zero_r  <= q4_zero_r;
  end

  // Q5: select the result
  assign alpha_nxt = q5_fresh_r ? q5_alpha_r : (q5_zero_r ? '0 : ladder_rdata);

  always_ff @(posedge i_clk) begin
    alpha_r <= alpha_nxt;
    alpha_cut_r <= q5_alpha_r;
  end

  // Separate flops keep the cut's Booth rows off the fanout of o_alpha
  for (genvar copy = 0; copy < ROW_COPIES; copy++) begin : g_rows
    (* keep *)
    always_ff @(posedge i_clk) begin
      alpha_rows_r[copy] <= alpha_nxt;
    end
  end

  assign o_alpha = alpha_r;
  assign o_alpha_rows = alpha_rows_r;
  assign o_alpha_cut = alpha_cut_r;

  // ---------------------------------------------------------------------------
  // Table ports: the build owns them while busy, queries otherwise

  // Jump and ladder writes are registered first, so no path runs from the node
  // table macro straight into the other two.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_we_r   <= 1'b0;
      ladder_we_r <= 1'b0;
    end else begin
      jump_we_r   <= (state_r == BUILD_WALK) && jump_write;
      ladder_we_r <= (state_r == BUILD_WALK) && ladder_write;
    end
  end

  always_ff @(posedge i_clk) begin
    jump_waddr_r   <= jump_addr(done_level, ~leaf_r, gain_r);
    jump_wdata_r   <= node_rdata.assigned ? node_rdata.pos : node_pos;
    ladder_waddr_r <= node_pos - 1'b1;
    ladder_wdata_r <= prev2_r;
  end

  assign jump_en = jump_we_r || q3_read;
  assign jump_we = jump_we_r;
  assign jump_addr_sel = jump_we_r ? jump_waddr_r : jump_addr(q3_level, q3_leaf_r, gain_r);
  assign jump_wdata = jump_wdata_r;
  assign ladder_en = ladder_we_r || q4_read;
  assign ladder_we = ladder_we_r;
  assign ladder_addr_sel = ladder_we_r ? ladder_waddr_r : q4_ladder_addr;
  assign ladder_wdata = ladder_wdata_r;

  always_comb begin
    node_we = 1'b0;
    node_waddr = prev_r;
    node_wdata = '{
        assigned: 1'b1,
        pos: node_pos,
        leaf: ~leaf_r,
        height: alpha_t'(done_step)
    };
    node_re = i_valid;
    node_raddr = i_alpha;

    if (state_r == BUILD_CLEAR) begin
      node_we = 1'b1;
      node_waddr = node_r;
      node_wdata = '0;
    end else if (state_r == BUILD_WALK) begin
      node_we = on_path;
      node_re = 1'b1;
      node_raddr = node_r;
    end
  end

`ifndef SYNTHESIS
  a_no_query_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !o_busy);

  // Paths cover every node once, one path per leaf, so the ladders fill
  // 2048 - 2 * leaves = 2 * last_leaf entries
  a_ladder_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == BUILD_WALK) && ladder_write |->
                   ((BASE_W + 1)'(base_r) + (BASE_W + 1)'(step_r) < (BASE_W + 1)'(LADDER_DEPTH + 2)));
  a_ladder_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == BUILD_WALK) && (state_nxt == BUILD_IDLE) && !start |->
                   (base_nxt == (BASE_W'(last_leaf) << 1)));

  // A node is assigned once per build
  a_path_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == BUILD_WALK) && node_we |-> !node_rdata.assigned);

  // Jump rows of every gain stay inside the table
  a_jump_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == BUILD_WALK) && jump_write |->
                   (((POS_W + LEVEL_W)'(done_level) << (4'(ALPHA_W) - gain_r)) <
                    (POS_W + LEVEL_W)'(LADDER_DEPTH)));

  a_gain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (i_gain <= 4'(ALPHA_W)));
`endif

endmodule
