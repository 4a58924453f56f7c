// Checker of the bit packing of the arithmetic coder, bound in
bind akb_cabac_bae_out bae_out_check u_out_check (.*);
