// =============================================================================
// tq_pfc.vlt : Verilator lint waivers
// =============================================================================
`verilator_config

// Hand-off valid, region, tag and vertex outputs
// These are read only by the bound checkers, which compare them with the
// scheduler strobes, so the synthesizable top level leaves them unloaded.
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'rb_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'rb_region'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'rb_tag'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'lk_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'lk_region'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'lk_tag'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'va_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'va_region'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'va_tag'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'va_vtx_tag'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'va_z0'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'va_vtx_missing'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'pp_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'pp_region'"
lint_off -rule UNUSEDSIGNAL -file "*/tq_pfc.v" -match "Signal is not used: 'pp_tag'"
