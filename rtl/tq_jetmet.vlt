// =============================================================================
// tq_jetmet.vlt : Verilator lint waivers
// =============================================================================
`verilator_config

// APB protection type
// The register file treats every access alike, so pprot has no load.
lint_off -rule UNUSEDSIGNAL -file "*/tq_jm_ctrl*.v" -match "Signal is not used: 'pprot'"
