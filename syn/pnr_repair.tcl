# Timing repair without the resizer's buffer cap, sourced before CTS and global route

# Every input that goes straight into a flop or a RAM needs the clock's insertion
# delay less the 20 ps minimum input delay in hold buffers, several per input bit.
# In a small unit with wide ports that passes the default cap of 20% of its
# instances, and the repair stops with violations left, so we raise the cap.
rename repair_timing_helper gv_capped_repair_timing_helper

proc repair_timing_helper {args} {
  gv_capped_repair_timing_helper -max_buffer_percent 300 {*}$args
}
