`verilator_config
// The package gives an int parameter a 3-bit literal, which is harmless but breaks a
// warnings-as-errors build. Waived here for that one declaration only.
lint_off -rule WIDTHEXPAND -file "*/rtl/pkg/sme_pkg.sv" -match "*SME_LINE_SIZE_LOG2*"
