[tasks]
order
data

[options]
mode bmc
order: depth 22
data: depth 16

[engines]
abc bmc3

[script]
order: read_slang -G CHECK_DATA=0 --top fv_datapath -f files.f
data: read_slang -G CHECK_DATA=1 --top fv_datapath -f files.f
prep -top fv_datapath

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
rtl = [line.strip() for line in open("../rtl/fly_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or os.path.basename(path).startswith(('fly_ram_rf', 'fly_datapath'))]
output("fly_pkg.sv %s" % pkg)
for path in [] + ["../" + path for path in units] + ['fv_datapath_order.sv', 'fv_datapath.sv']:
    output(path)
--pycode-end--

[file files.f]
--pycode-begin--
import os
rtl = [line.strip() for line in open("../rtl/fly_top.f") if line.strip()]
units = [path for path in rtl if path.endswith("_if.sv") or os.path.basename(path).startswith(('fly_ram_rf', 'fly_datapath'))]
for path in ["fly_pkg.sv"] + [] + units + ['fv_datapath_order.sv', 'fv_datapath.sv']:
    output(os.path.basename(path))
--pycode-end--
