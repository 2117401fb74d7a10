[tasks]
gap
store
reach

[options]
gap: mode prove
gap: depth 4
store: mode prove
reach: mode cover
reach: depth 30

[engines]
gap: smtbmc yices
store: abc pdr
reach: smtbmc yices

[script]
gap: read_slang --top fv_trn_track -f files.f
store: read_slang --top fv_trn_track -G REAL_STORE=1 -f files.f -f store.f
reach: read_slang --top fv_trn_track -G REAL_STORE=1 -f files.f -f store.f
prep -top fv_trn_track
store: flatten
store: cutpoint c:$driver$u_track.u_osc.u_div.* c:$driver$u_track.u_osc.u_offset.* c:$driver$u_track.product_q*
store: cutpoint c:$driver$u_track.u_osc.delay_q* c:$driver$u_track.u_osc.cand_q* c:$driver$u_track.u_osc.measured_q1*
store: cutpoint c:$driver$u_track.u_osc.count_q* c:$driver$u_track.u_osc.stat_q* c:$driver$u_track.u_vote.offset_q*
store: cutpoint c:$driver$u_track.e_rd_q* c:$driver$u_track.e_gate_q* c:$driver$u_track.sum_before_q*
store: cutpoint c:$driver$g_store.u_store.act_q* c:$driver$g_store.u_store.offs_q* c:$driver$g_store.u_store.u_offset.*
store: cutpoint c:$driver$g_store.u_store.u_ram.* c:$driver$g_store.u_store.op_data_q* c:$driver$g_store.u_store.win_rdata_q*

[files]
--pycode-begin--
import os
def store_files():
    names = [line.strip().split("/")[-1] for line in open("../rtl/fly_trn_top.f")]
    return [n for n in names if n == "fly_trn_ram.sv" or n.startswith("fly_trn_store")]
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
output("fly_pkg.sv %s" % pkg)
for path in ["fly_trn_cfg_if.sv", "fly_trn_trk_if.sv", "fly_trn_res_if.sv", "fly_trn_mon_if.sv",
             "fly_trn_code_if.sv", "fly_trn_codes_if.sv", "fly_trn_stat_if.sv", "fly_trn_win_if.sv",
             "fly_trn_trial_if.sv", "fly_trn_ld_if.sv", "fly_trn_drift_if.sv", "fly_trn_offset.sv",
             "fly_trn_div.sv", "fly_trn_track_rank.sv", "fly_trn_track_osc.sv",
             "fly_trn_track_vote.sv", "fly_trn_track.sv"]:
    output("../rtl/" + path)
for path in store_files():
    output("../rtl/" + path)
output("fv_trn_track.sv")
--pycode-end--

[file store.f]
--pycode-begin--
def store_files():
    names = [line.strip().split("/")[-1] for line in open("../rtl/fly_trn_top.f")]
    return [n for n in names if n == "fly_trn_ram.sv" or n.startswith("fly_trn_store")]
for path in store_files():
    output(path)
--pycode-end--

[file fly_trn_pkg.sv]
--pycode-begin--
# short vote, gap and interval counters
sizes = {"VOTE_W": 4, "GAP_TIMEOUT_W": 4, "INTERVAL_W": 2, "INTERVAL_UNIT_LOG2": 1}
for line in open("../rtl/fly_trn_pkg.sv"):
    for name, value in sizes.items():
        if line.strip().startswith("localparam int %s = " % name):
            line = "  localparam int %s = %d;\n" % (name, value)
    output(line.rstrip("\n"))
--pycode-end--

[file files.f]
fly_pkg.sv
fly_trn_pkg.sv
fly_trn_cfg_if.sv
fly_trn_trk_if.sv
fly_trn_res_if.sv
fly_trn_mon_if.sv
fly_trn_code_if.sv
fly_trn_codes_if.sv
fly_trn_stat_if.sv
fly_trn_win_if.sv
fly_trn_trial_if.sv
fly_trn_ld_if.sv
fly_trn_drift_if.sv
fly_trn_offset.sv
fly_trn_div.sv
fly_trn_track_rank.sv
fly_trn_track_osc.sv
fly_trn_track_vote.sv
fly_trn_track.sv
fv_trn_track.sv
