`verilator_config

// Lint waivers of the regulator, each with its reason

// The package serves every unit, so a given unit leaves most of its constants unread
lint_off -rule UNUSEDPARAM -file "*/crl_mbr_pkg.sv"

// Every transfer is one beat and a write's beats are counted from AWLEN, so WLAST from
// upstream is accepted and not looked at
lint_off -rule UNUSEDSIGNAL -file "*/crl_mbr.sv" -match "*'i_s_wlast'*"
