// payload.f: file list of the FAST payload subsystem, paths from the repository root: the file
// lists of the three blocks it instantiates, then the shared wrappers and units of its own.
-f rtl/counter_bank/counter_bank.f
-f rtl/compressor/compressor.f
-f rtl/formatter/formatter.f
+incdir+rtl/payload
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/common/wp_ram_1r1w.v
rtl/common/wp_ram_1p.v
rtl/payload/pl_mem_arb.v
rtl/payload/pl_job_seq.v
rtl/payload/pl_packetizer.v
rtl/payload/pl_code_fifo.v
rtl/payload/fast_payload.v
