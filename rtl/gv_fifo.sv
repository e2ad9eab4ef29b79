// First-word-fall-through FIFO.
// Below 32 entries and up to 4,096 bits the entries are flops and o_rdata is
// read straight from the head entry. Other FIFOs keep their entries in a
// gv_ram_1r1w and prefetch up to two words into a flop buffer, so o_rdata
// still comes from flops, a pop every cycle is sustained and the flop count
// does not grow with the depth. A push into an empty FIFO is visible the next
// cycle in both forms.
module gv_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int RAM_MIN_DEPTH = 32;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  // Occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  if ((DEPTH < RAM_MIN_DEPTH) && (WIDTH * DEPTH <= FLOP_LIMIT_BITS)) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem[wr_ptr_r] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    assign o_rdata = mem[rd_ptr_r];
    assign o_empty = (count_r == '0);

  end else begin : g_ram

    localparam int PREFETCH = 2;

    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [COUNT_W-1:0] stored_r;
    logic read_pending_r;
    logic [WIDTH-1:0] ram_rdata;
    logic [PREFETCH-1:0][WIDTH-1:0] buffer_r;
    logic [1:0] buffer_count_r;
    logic head_r;
    logic [1:0] buffer_room;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic tail;

    // A push goes straight to the buffer while nothing older is in the RAM,
    // landing behind a word arriving from the RAM in the same cycle.
    assign buffer_room = 2'(PREFETCH) - buffer_count_r - 2'(read_pending_r) + 2'(pop);
    assign bypass = push && (stored_r == '0) && (buffer_room != '0);
    assign ram_write = push && !bypass;

    // Prefetch when the word will have a place on arrival
    assign ram_read = (stored_r != '0) && (buffer_room != '0);

    assign tail = head_r ^ buffer_count_r[0];

    gv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (ram_write),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_wdata),
        .i_re   (ram_read),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        stored_r <= '0;
        read_pending_r <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
        stored_r <= stored_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
        read_pending_r <= ram_read;
      end
    end

    // Prefetch buffer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        buffer_count_r <= '0;
        head_r <= 1'b0;
      end else begin
        buffer_count_r <= buffer_count_r + 2'(read_pending_r) + 2'(bypass) - 2'(pop);
        if (pop) begin
          head_r <= !head_r;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_pending_r) begin
        buffer_r[tail] <= ram_rdata;
      end
      if (bypass) begin
        buffer_r[tail^read_pending_r] <= i_wdata;
      end
    end

    assign o_rdata = buffer_r[head_r];
    assign o_empty = (buffer_count_r == '0);

`ifndef SYNTHESIS
    // The buffer is full whenever older words wait in the RAM, so it never
    // runs dry while the FIFO holds data.
    a_buffer_full_while_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (stored_r != '0) |-> ((buffer_count_r + 2'(read_pending_r)) == 2'(PREFETCH)));

    a_occupancy_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == stored_r + COUNT_W'(read_pending_r) + COUNT_W'(buffer_count_r));
`endif

  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop from an empty FIFO");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_empty_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (count_r == '0));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));
`endif

endmodule
