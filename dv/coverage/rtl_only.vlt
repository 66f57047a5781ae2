`verilator_config

// Line and branch points only in shipped RTL. Covergroups are unaffected.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*rtl/chk/*"
