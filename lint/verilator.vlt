`verilator_config

// APB protection attributes carry no meaning for this register file
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgw_regs.v" -match "*'pprot'*"

// Reserved write-data bits between register fields are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgw_regs.v" -match "*'pwdata'*"

// The demapper window takes the same APB attributes and ignores them too
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgw_dm_regs.v" -match "*'pprot'*"

// Reserved write-data bits between demapper register fields are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgw_dm_regs.v" -match "*'pwdata'*"
