# hooks after the clock tree: the second hold repair, then the reset delay
set post_cts_dir [file dirname [info script]]
source $post_cts_dir/hold_buffers.tcl
source $post_cts_dir/reset_delay.tcl
