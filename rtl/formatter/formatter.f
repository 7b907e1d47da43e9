// formatter.f: file list of the frame formatter, in dependency order, paths from the repository root.
+incdir+rtl/formatter
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/common/wp_randomizer.v
rtl/formatter/ff_line_encoder.v
rtl/formatter/ff_serializer.v
rtl/formatter/ff_sequencer.v
rtl/formatter/fast_frame_formatter.v
