`verilator_config
// The SRAM macro models come with the PDK and are read only to resolve the
// macro instances of the RAM wrappers; their own style is not ours to lint.
lint_off -file "*/sg13g2_sram/*"
