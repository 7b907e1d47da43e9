// expander.f: file list of the FAST expander, in dependency order, paths from the repository root.
+incdir+rtl/expander
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/common/wp_stream_slice.v
rtl/expander/fx_decode.v
rtl/expander/fx_place.v
rtl/expander/fast_expander.v
