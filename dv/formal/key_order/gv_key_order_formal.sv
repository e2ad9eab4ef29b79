// Key order of gv_cache_pkg against the plain subtract, for every pair of keys
module gv_key_order_formal
  import gv_pkg::*;
  import gv_cache_pkg::*;
(
    input key_t i_first,
    input key_t i_second
);

  function automatic logic subtract_order(key_t first, key_t second);
    seq_t distance;
    distance = second.seq - first.seq;
    if (distance == '0) return first.rank < second.rank;
    return !distance[SEQ_W-1];
  endfunction

  always_comb begin
    a_same_order : assert (key_older(i_first, i_second) == subtract_order(i_first, i_second));
  end

endmodule
