`verilator_config

// APB protection attributes carry no meaning for this register file
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgw_regs.v" -match "*'pprot'*"

// Reserved write-data bits between register fields are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgw_regs.v" -match "*'pwdata'*"
