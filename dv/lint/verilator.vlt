`verilator_config
// Arua-PTV Verilator lint waivers, one rule per line with its reason
lint_off -rule UNUSEDPARAM -file "*rtl/common/apv_pkg.sv"  // shared constants describe the whole block, and each unit uses only some of them
