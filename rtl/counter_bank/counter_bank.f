// counter_bank.f: file list of the FAST counter bank, in dependency order, paths from the repository root.
+incdir+rtl/counter_bank
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/common/wp_sync_bit.v
rtl/common/wp_ram_1r1w.v
rtl/common/wp_stream_slice.v
rtl/counter_bank/cb_event_in.v
rtl/counter_bank/cb_interval.v
rtl/counter_bank/cb_counters.v
rtl/counter_bank/cb_dump.v
rtl/counter_bank/fast_counter_bank.v
