// Dispatch ordering properties in simulation.
bind jsd_disp jsd_disp_check #(.ENGINES(ENGINES)) u_disp_check (.*);
