// Reorder buffer ordering properties in simulation.
bind jsd_rob jsd_rob_check #(.ENGINES(ENGINES)) u_rob_check (.*);
