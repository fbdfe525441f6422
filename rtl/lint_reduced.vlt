`verilator_config
// The reduced build narrows tables while the package keeps full-width slot, tag and namespace fields,
// so the upper bits of those fields are unused there
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used*"
