# Hold repair of a layout may add buffers up to the cell count of the block itself.
# With a 0 ps minimum input delay every registered input of a small control block needs about
# two hold buffers, so tic_core_ctrl and tic_core_cfg reached the default limit of 20 % in clock
# tree synthesis with slack still missing.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
}
