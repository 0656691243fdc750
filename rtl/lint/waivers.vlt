// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// The shared package defines constants for every unit and for features built later
lint_off -rule UNUSEDPARAM -file "*rtl/common/wv_pkg.sv"

// The scan package serves the transform unit and the tokenizer, and each reads only some tables
lint_off -rule UNUSEDPARAM -file "*rtl/common/wv_scan_pkg.sv"

// The synchronized reset drives asynchronous resets downstream by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/wv_rst_sync.sv"

// Two idle outputs of the memory engine's write clients have no reader in the top
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wv_venc_top.sv"

// The filter mask reads the filter fields of the mode info, and the vector and reference are for the MV field
lint_off -rule UNUSEDSIGNAL -file "*rtl/lf/wv_lf_mask.sv" -match "*'mi_i'*"
