// compressor.f: file list of the FAST compressor, in dependency order, paths from the repository root.
+incdir+rtl/compressor
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/compressor/fc_state_counter.v
rtl/compressor/fc_engine.v
rtl/compressor/fc_job_ctrl.v
rtl/compressor/fc_fetch.v
rtl/compressor/fc_store.v
rtl/compressor/fast_compressor.v
