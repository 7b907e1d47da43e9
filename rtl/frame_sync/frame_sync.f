// frame_sync.f: file list of the PCM frame synchronizer, in dependency order, paths from the repository root.
+incdir+rtl/frame_sync
+incdir+rtl/common
rtl/common/wp_reset_sync.v
rtl/common/wp_sync_bit.v
rtl/common/wp_derandomizer.v
rtl/frame_sync/fs_bit_in.v
rtl/frame_sync/fs_correlator.v
rtl/frame_sync/fs_frame_fsm.v
rtl/frame_sync/fs_word_out.v
rtl/frame_sync/fs_subframe.v
rtl/frame_sync/pcm_frame_sync.v
