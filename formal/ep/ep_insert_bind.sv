// Checker of the insertion stages, bound into akb_ep
bind akb_ep ep_insert_check u_insert_check (.*);
