`verilator_config

// Lint waivers, one a line, each with its reason
lint_off -rule UNUSEDPARAM -file "*rtl/common/dv_pkg.sv"  // The package serves every unit, so one build uses a subset of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/vq/dv_smx_pkg.sv"  // The softmax modules share the package, and each top uses a subset of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/vq/dv_vq_pkg.sv"  // Each VQ block uses part of the package, and the softmax blocks are linted as tops of their own
