# Timing repair with the buffer cap raised, sourced before CTS and global route

# Every input that goes straight into a flop or a RAM needs the clock's insertion
# delay less the 20 ps minimum input delay in hold buffers, several per input bit.
# In a small unit with wide ports that passes the default cap of 20% of its
# instances, and the repair stops with violations left, so we raise the cap
# to its limit of 100%.
rename repair_timing_helper gv_capped_repair_timing_helper

proc repair_timing_helper {args} {
  gv_capped_repair_timing_helper -max_buffer_percent 100 {*}$args
}
