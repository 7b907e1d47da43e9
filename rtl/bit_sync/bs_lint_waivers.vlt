// bs_lint_waivers.vlt: Verilator waivers of the PCM bit synchronizer, each with its reason.
`verilator_config

// Each unit uses a subset of the shared constants of the localparam include file.
// In version 5.052, -file names the included file only when -match is given too.
lint_off -rule UNUSEDPARAM -file "*bs_defs.vh" -match "*"

// The sample's band needs only the top two bits of the phase-plus-half-step sum; the lower bits
// exist for their carry.
lint_off -rule UNUSEDSIGNAL -file "*bs_nco.v" -match "*nc_centre_c*"
