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
store: read_slang --top fv_trn_track -G REAL_STORE=1 -f files.f fly_trn_ram.sv fly_trn_store.sv
reach: read_slang --top fv_trn_track -G REAL_STORE=1 -f files.f fly_trn_ram.sv fly_trn_store.sv
prep -top fv_trn_track

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
output("fly_pkg.sv %s" % pkg)
for path in ["fly_trn_cfg_if.sv", "fly_trn_trk_if.sv", "fly_trn_res_if.sv", "fly_trn_mon_if.sv",
             "fly_trn_code_if.sv", "fly_trn_codes_if.sv", "fly_trn_stat_if.sv", "fly_trn_win_if.sv",
             "fly_trn_trial_if.sv", "fly_trn_ld_if.sv", "fly_trn_track_rank.sv", "fly_trn_track_osc.sv",
             "fly_trn_track_vote.sv", "fly_trn_track.sv", "fly_trn_ram.sv", "fly_trn_store.sv"]:
    output("../rtl/" + path)
output("fv_trn_track.sv")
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
fly_trn_track_rank.sv
fly_trn_track_osc.sv
fly_trn_track_vote.sv
fly_trn_track.sv
fv_trn_track.sv
