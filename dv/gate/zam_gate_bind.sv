// Binds the input recorder into the RTL top for the reference run.
bind zam_top zam_gate_recorder u_gate_recorder (.*);
