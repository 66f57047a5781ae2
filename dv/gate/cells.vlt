`verilator_config

// The ASAP7 cell models carry specify blocks for timing, which a zero-delay
// run does not need.
lint_off -rule SPECIFYIGN -file "*/verilog/stdcell/*"
