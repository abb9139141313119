// Pair enumerator properties in simulation.
bind jsd_pen jsd_pen_check u_pen_check (.*);
