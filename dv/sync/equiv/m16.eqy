# reset value of the search result valid against the unmutated rsearch, seen through the
# framer; the result path with its tag registers, the carrier states, the waiting flags and
# the slot counter are left unmatched, so a partition sees how soon after reset a result
# can be taken, and pdr runs from one zero initial state shared by both designs
[gold]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/sync/iw_sync_pkg.sv @ROOT@/rtl/sync/iw_sync_tables_pkg.sv @ROOT@/rtl/sync/iw_sync_framer.sv @ROOT@/rtl/sync/iw_sync_rsearch.sv @ROOT@/dv/sync/equiv/iw_sync_result_path.sv --top iw_sync_result_path
prep -top iw_sync_result_path
flatten
memory_map
async2sync
setundef -zero -undriven -init

[gate]
read_slang -DIW_NO_ASSERT -I @ROOT@/rtl @ROOT@/rtl/iw_pkg.sv @ROOT@/rtl/sync/iw_sync_pkg.sv @ROOT@/rtl/sync/iw_sync_tables_pkg.sv @ROOT@/rtl/sync/iw_sync_framer.sv @GATE@ @ROOT@/dv/sync/equiv/iw_sync_result_path.sv --top iw_sync_result_path
prep -top iw_sync_result_path
flatten
memory_map
async2sync
setundef -zero -undriven -init

[match iw_sync_result_path]
gold-nomatch slot_q
gate-nomatch slot_q
gold-nomatch row
gate-nomatch row
gold-nomatch search_result
gate-nomatch search_result
gold-nomatch u_rsearch.result_o
gate-nomatch u_rsearch.result_o
gold-nomatch u_rsearch.carrier_q
gate-nomatch u_rsearch.carrier_q
gold-nomatch u_rsearch.epoch_q
gate-nomatch u_rsearch.epoch_q
gold-nomatch u_rsearch.frame_q
gate-nomatch u_rsearch.frame_q
gold-nomatch u_framer.search_i
gate-nomatch u_framer.search_i
gold-nomatch u_framer.row_i
gate-nomatch u_framer.row_i
gold-nomatch u_framer.rc
gate-nomatch u_framer.rc
gold-nomatch u_framer.row_live
gate-nomatch u_framer.row_live
gold-nomatch u_framer.row_framing
gate-nomatch u_framer.row_framing
gold-nomatch u_framer.row_end
gate-nomatch u_framer.row_end
gold-nomatch u_framer.detect_take
gate-nomatch u_framer.detect_take
gold-nomatch u_framer.result_q
gate-nomatch u_framer.result_q
gold-nomatch u_framer.result_take
gate-nomatch u_framer.result_take
gold-nomatch u_framer.result_live
gate-nomatch u_framer.result_live
gold-nomatch u_framer.result_pass
gate-nomatch u_framer.result_pass
gold-nomatch u_framer.sc
gate-nomatch u_framer.sc
gold-nomatch u_framer.state_q
gate-nomatch u_framer.state_q
gold-nomatch u_framer.ref_wait_q
gate-nomatch u_framer.ref_wait_q
gold-nomatch u_framer.ref_timeout
gate-nomatch u_framer.ref_timeout
gold-nomatch u_framer.status_o
gate-nomatch u_framer.status_o
gold-nomatch u_framer.loop_track_o
gate-nomatch u_framer.loop_track_o
gold-nomatch status
gate-nomatch status
gold-nomatch loop_track
gate-nomatch loop_track

[strategy pdr]
use sby
xprop off
engine abc pdr
timeout 600
