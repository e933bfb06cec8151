`verilator_config

// Lint waivers, each with its reason

// The package serves every unit and both builds, so some constants have no reader in a
// given build
lint_off -rule UNUSEDPARAM -file "*/crl_pkg.sv"

// bank_of takes a whole set and reads only its bank bits
lint_off -rule UNUSEDSIGNAL -file "*/crl_pkg.sv" -match "*'set'*"

// Every upstream access is taken as one full line, so these AXI attributes are accepted and
// not looked at
lint_off -rule UNUSEDSIGNAL -file "*/crl_llc_slice.sv" -match "*'i_s_a?size'*"
lint_off -rule UNUSEDSIGNAL -file "*/crl_llc_slice.sv" -match "*'i_s_a?burst'*"
lint_off -rule UNUSEDSIGNAL -file "*/crl_llc_slice.sv" -match "*'i_s_a?lock'*"
lint_off -rule UNUSEDSIGNAL -file "*/crl_llc_slice.sv" -match "*'i_s_a?cache'*"
lint_off -rule UNUSEDSIGNAL -file "*/crl_llc_slice.sv" -match "*'i_s_a?prot'*"
lint_off -rule UNUSEDSIGNAL -file "*/crl_llc_slice.sv" -match "*'i_s_a?qos'*"
