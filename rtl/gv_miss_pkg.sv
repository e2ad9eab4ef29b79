// Types and helpers of the miss unit
package gv_miss_pkg;
  import gv_pkg::*;

  localparam int MISS_SLOTS = EVENT_MSHRS + SWEEP_SLOTS;
  localparam int MISS_SLOT_W = $clog2(MISS_SLOTS);
  localparam int BASE_HIGH_W = AXI_ADDR_W - SLOT_SHIFT - QPN_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [MISS_SLOT_W-1:0] miss_slot_t;
  typedef logic [MISS_SLOTS-1:0] miss_set_t;
  typedef logic [AXI_ADDR_W-1:SLOT_SHIFT] slot_base_t;
  typedef logic [BASE_HIGH_W-1:0] base_high_t;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_WAIT_WB = 3'd1,
    SLOT_AR      = 3'd2,
    SLOT_READ    = 3'd3,
    SLOT_FILL    = 3'd4,
    SLOT_LIVE    = 3'd5
  } slot_state_e;

  // The upper address bits take the carry of the QPN add from a registered base + 1, so the
  // ripple chain is only as long as the QPN.
  function automatic logic [AXI_ADDR_W-1:0] slot_address(slot_base_t base,
                                                         base_high_t base_high_next, qpn_t qpn);
    logic [QPN_W:0] low;
    base_high_t high;
    low  = {1'b0, base[SLOT_SHIFT+QPN_W-1:SLOT_SHIFT]} + {1'b0, qpn};
    high = low[QPN_W] ? base_high_next : base[AXI_ADDR_W-1:SLOT_SHIFT+QPN_W];
    return {high, low[QPN_W-1:0], SLOT_SHIFT'(0)};
  endfunction

  // Lowest set bit as a one-hot vector, through a log-depth prefix OR
  function automatic miss_set_t lowest_slot(miss_set_t request);
    miss_set_t below;
    below = request << 1;
    for (int d = 1; d < MISS_SLOTS; d *= 2) below |= below << d;
    return request & ~below;
  endfunction

  // Index of a one-hot (or empty) vector
  function automatic miss_slot_t slot_index(miss_set_t onehot);
    miss_slot_t index;
    index = '0;
    for (int s = 0; s < MISS_SLOTS; s++) index |= onehot[s] ? miss_slot_t'(s) : '0;
    return index;
  endfunction

  function automatic miss_set_t slot_decode(logic valid, miss_slot_t index);
    miss_set_t onehot;
    onehot = '0;
    onehot[index] = valid;
    return onehot;
  endfunction

endpackage
