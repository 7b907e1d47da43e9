// pl_lint_waivers.vlt: Verilator waivers of the FAST payload subsystem, each with its reason.
`verilator_config

// Each unit uses a subset of the shared constants of the localparam include file.
// In version 5.052, -file names the included file only when -match is given too.
lint_off -rule UNUSEDPARAM -file "*pl_defs.vh" -match "*"
// The three blocks' file lists each name the shared wrappers they use, and so does the
// payload's; the same file is read again and Verilator keeps the first reading.
lint_off -rule MODDUP -file "*rtl/common/*.v" -match "*"
// Compressor outputs the payload has no use for: the destination address (the packetizer
// takes the bytes in order), the last-byte flag and the done's illegal flag (the packetizer
// counts and sees the done itself) and busy (the job sequencer tracks its running job).
lint_off -rule UNUSEDSIGNAL -file "*fast_payload.v" -match "*fc_wr_addr*"
lint_off -rule UNUSEDSIGNAL -file "*fast_payload.v" -match "*fc_wr_last*"
lint_off -rule UNUSEDSIGNAL -file "*fast_payload.v" -match "*fc_done_illegal*"
lint_off -rule UNUSEDSIGNAL -file "*fast_payload.v" -match "*fc_busy*"
