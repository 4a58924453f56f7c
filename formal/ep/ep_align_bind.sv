// Checker of the realignment stage, bound into akb_ep
bind akb_ep ep_align_check u_align_check (.*);
