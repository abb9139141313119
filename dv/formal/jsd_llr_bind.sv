// Radius properties in simulation.
bind jsd_llr jsd_llr_check u_llr_check (.*);
