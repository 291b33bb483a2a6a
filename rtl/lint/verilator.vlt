`verilator_config

// Package constants serve every unit and both builds, so a constant that one
// build or one unit leaves unused is not a defect
lint_off -rule UNUSEDPARAM -file "*/kh_pkg.sv"

// Assertions name rst_ni in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/kh_nvme.sv" -match "*kh_nvme.rst_n'*"

// An output left open on purpose is written as an empty connection, as in .count_o()
lint_off -rule PINCONNECTEMPTY

// The port 0 chunk header is decoded whole for an assertion that reads only its tag and firmware-slot fields
lint_off -rule UNUSEDSIGNAL -file "*/kh_nvme.sv" -match "*'p0_hdr'*"
