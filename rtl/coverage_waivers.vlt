// coverage_waivers.vlt: Verilator coverage exclusions for make coverage, each with its reason
// in the comment line above it. An exclusion is only for a line or branch that the design
// cannot reach, never for logic the tests leave out; none is listed.
`verilator_config
