[tasks]
own
bound
reach

[options]
own: mode prove
bound: mode bmc
bound: depth 56
reach: mode cover
reach: depth 40

[engines]
own: abc pdr
bound: abc bmc3
reach: smtbmc yices

[script]
own: read_slang -G BOUNDS=0 --top fv_trn_ctl -f files.f
bound: read_slang -G BOUNDS=1 --top fv_trn_ctl -f files.f
reach: read_slang -G BOUNDS=1 --top fv_trn_ctl -f files.f
prep -top fv_trn_ctl

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
rtl = [line.strip() for line in open("../rtl/fly_trn_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or path.endswith("fly_trn_pkg.sv") or os.path.basename(path).startswith('fly_trn_ctl')]
output("fly_pkg.sv %s" % pkg)
for path in ["../" + path for path in units] + ['fv_trn_ctl_window.sv', 'fv_trn_ctl.sv']:
    output(path)
--pycode-end--

[file files.f]
--pycode-begin--
import os
rtl = [line.strip() for line in open("../rtl/fly_trn_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or path.endswith("fly_trn_pkg.sv") or os.path.basename(path).startswith('fly_trn_ctl')]
for path in ["fly_pkg.sv"] + units + ['fv_trn_ctl_window.sv', 'fv_trn_ctl.sv']:
    output(os.path.basename(path))
--pycode-end--
