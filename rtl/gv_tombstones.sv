// Tombstones of destroyed BUSY QPs, {qpn, incarnation}, freed by a discard or a stray completion
module gv_tombstones
  import gv_pkg::*;
#(
    parameter int ENTRIES = TOMBSTONES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Insert at destroy
    input  logic i_ins_valid,
    input  qpn_t i_ins_qpn,
    input  logic i_ins_incarnation,
    output logic o_full,

    // Query by QPN at create
    input  qpn_t i_query_qpn,
    output logic o_query_hit,

    // Clear, port 0 stray completion and port 1 arbiter discard
    input logic [1:0] i_clr_valid,
    input qpn_t [1:0] i_clr_qpn,
    input logic [1:0] i_clr_incarnation,

    // Check of a node entering a ready-list head buffer
    input  qpn_t i_check_qpn,
    input  logic i_check_incarnation,
    output logic o_check_hit
);

  localparam int INDEX_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0] valid_r;
  qpn_t [ENTRIES-1:0] qpn_r;
  logic [ENTRIES-1:0] incarnation_r;

  // First free entry
  logic [INDEX_W-1:0] free_index;

  always_comb begin
    free_index = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_r[entry]) free_index = INDEX_W'(entry);
    end
  end

  // Reported full in reset, so nothing is inserted then
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_full = !ready_r || (&valid_r);

  // Matches
  logic [ENTRIES-1:0] query_match;
  logic [ENTRIES-1:0] clear_match;

  always_comb begin
    clear_match = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      query_match[entry] = valid_r[entry] && (qpn_r[entry] == i_query_qpn);
      for (int port = 0; port < 2; port++) begin
        if (i_clr_valid[port] && valid_r[entry] && (qpn_r[entry] == i_clr_qpn[port]) &&
            (incarnation_r[entry] == i_clr_incarnation[port])) begin
          clear_match[entry] = 1'b1;
        end
      end
    end
  end

  assign o_query_hit = |query_match;

  always_comb begin
    o_check_hit = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (valid_r[entry] && (qpn_r[entry] == i_check_qpn) &&
          (incarnation_r[entry] == i_check_incarnation)) begin
        o_check_hit = 1'b1;
      end
    end
  end

  // Update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (clear_match[entry]) begin
          valid_r[entry] <= 1'b0;
        end
      end
      if (i_ins_valid && !o_full) begin
        valid_r[free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ins_valid && !o_full) begin
      qpn_r[free_index] <= i_ins_qpn;
      incarnation_r[free_index] <= i_ins_incarnation;
    end
  end

`ifndef SYNTHESIS
  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> !o_full)
  else $error("tombstone insert into a full table");

  // Create waits while a tombstone for the QPN exists, so QPNs are unique
  a_insert_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ins_valid |-> !(|(valid_r & ~clear_match & query_match_for(
      i_ins_qpn
  ))));

  function automatic logic [ENTRIES-1:0] query_match_for(qpn_t qpn);
    logic [ENTRIES-1:0] match;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      match[entry] = (qpn_r[entry] == qpn);
    end
    return match;
  endfunction

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_ins_valid, i_clr_valid}));
`endif

endmodule
