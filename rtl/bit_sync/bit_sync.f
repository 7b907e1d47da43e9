// bit_sync.f: file list of the PCM bit synchronizer, in dependency order,
// paths from the repository root.
+incdir+rtl/bit_sync
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/common/wp_sync_bit.v
rtl/common/wp_derandomizer.v
rtl/bit_sync/bs_line_in.v
rtl/bit_sync/bs_config.v
rtl/bit_sync/bs_loop_filter.v
rtl/bit_sync/bs_nco.v
rtl/bit_sync/bs_integrate.v
rtl/bit_sync/bs_decoder.v
rtl/bit_sync/bs_lock.v
rtl/bit_sync/pcm_bit_sync.v
