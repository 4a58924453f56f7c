// Checkers bound into the feedback unit and its input queue
bind akb_rc_fb rc_fb_check #(
    .NUM_STREAMS(NUM_STREAMS),
    .SLICES_IN_FLIGHT(SLICES_IN_FLIGHT)
) u_check (.*);
bind akb_fifo rc_fb_queue_check #(.DEPTH(DEPTH)) u_queue_check (.*);
