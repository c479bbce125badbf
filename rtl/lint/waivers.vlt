`verilator_config

// The package holds every shared constant and helper, and each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*tls_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*tls_pkg.sv"

// Assertions sample the asynchronous reset in their disable clause.
lint_off -rule SYNCASYNCNET -file "*lib/tls_*.sv"
lint_off -rule SYNCASYNCNET -file "*tls_*.sv"
