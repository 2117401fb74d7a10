[tasks]
progress
reach

[options]
progress: mode bmc
progress: depth 100
reach: mode cover
reach: depth 24

[engines]
progress: abc bmc3
reach: smtbmc yices

[script]
read_slang --top fv_seq -f files.f
prep -top fv_seq

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
rtl = [line.strip() for line in open("../rtl/fly_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or os.path.basename(path).startswith(('fly_seq',))]
output("fly_pkg.sv %s" % pkg)
for path in ['fv_ram_sp_free.sv'] + ["../" + path for path in units] + ['fv_seq_progress.sv', 'fv_seq.sv']:
    output(path)
--pycode-end--

[file files.f]
--pycode-begin--
import os
rtl = [line.strip() for line in open("../rtl/fly_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or os.path.basename(path).startswith(('fly_seq',))]
for path in ["fly_pkg.sv"] + ['fv_ram_sp_free.sv'] + units + ['fv_seq_progress.sv', 'fv_seq.sv']:
    output(os.path.basename(path))
--pycode-end--
