[tasks]
own
grant
timing
hp_row
hp_cas
hp_margin_row
hp_margin_cas
hp_sp2
own_full

[options]
own: mode prove
grant: mode bmc
grant: depth 56
timing: mode bmc
timing: depth 14
hp_row: mode bmc
hp_row: depth 20
hp_cas: mode bmc
hp_cas: depth 20
hp_margin_row: mode bmc
hp_margin_row: depth 20
hp_margin_cas: mode bmc
hp_margin_cas: depth 20
hp_sp2: mode bmc
hp_sp2: depth 56
own_full: mode bmc
own_full: depth 12

[engines]
own: abc pdr
grant: abc bmc3
timing: abc bmc3
hp_row: abc bmc3
hp_cas: abc bmc3
hp_margin_row: abc bmc3
hp_margin_cas: abc bmc3
hp_sp2: abc bmc3
own_full: abc bmc3

[script]
own: read_slang -G PROOF=0 --top fv_sched -f files.f
own_full: read_slang -G PROOF=0 --top fv_sched -f files.f
grant: read_slang -G PROOF=3 --top fv_sched -f files.f
timing: read_slang -G PROOF=1 --top fv_sched -f files.f
hp_row: read_slang -G PROOF=2 -G HP_SLACK=16 -G HP_TIMING_MAX=3 -G HP_PART=1 --top fv_sched -f files.f
hp_cas: read_slang -G PROOF=2 -G HP_SLACK=16 -G HP_TIMING_MAX=3 -G HP_PART=2 --top fv_sched -f files.f
hp_margin_row: read_slang -G PROOF=2 -G HP_SLACK=16 -G HP_RAS_MARGIN=2 -G HP_PART=1 --top fv_sched -f files.f
hp_margin_cas: read_slang -G PROOF=2 -G HP_SLACK=16 -G HP_RAS_MARGIN=2 -G HP_PART=2 --top fv_sched -f files.f
hp_sp2: read_slang -G PROOF=2 -G HP_SLACK=16 -G HP_PROFILE_SP2=1 --top fv_sched -f files.f
prep -top fv_sched

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
rtl = [line.strip() for line in open("../rtl/fly_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or os.path.basename(path).startswith(('fly_sched',))]
output("fly_pkg.sv %s" % pkg)
for path in [] + ["../" + path for path in units] + ['../dv/model/timing_mon_pkg.sv', '../dv/model/timing_mon.sv', 'fv_sched_env.sv', 'fv_sched_own.sv', 'fv_sched_timing.sv', 'sva/fly_open_rows.sv', 'fv_sched_hp.sv', 'fv_sched.sv']:
    output(path)
--pycode-end--

[file files.f]
--pycode-begin--
import os
rtl = [line.strip() for line in open("../rtl/fly_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or os.path.basename(path).startswith(('fly_sched',))]
for path in ["fly_pkg.sv"] + [] + units + ['../dv/model/timing_mon_pkg.sv', '../dv/model/timing_mon.sv', 'fv_sched_env.sv', 'fv_sched_own.sv', 'fv_sched_timing.sv', 'sva/fly_open_rows.sv', 'fv_sched_hp.sv', 'fv_sched.sv']:
    output(os.path.basename(path))
--pycode-end--
