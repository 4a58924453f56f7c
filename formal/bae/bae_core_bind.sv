// Checker of the arithmetic coder core, bound in
bind akb_cabac_bae_core bae_core_check #(.OutW(OutW)) u_core_check (.*);
