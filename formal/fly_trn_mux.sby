[tasks]
own
reach

[options]
own: mode prove
reach: mode cover
reach: depth 12

[engines]
own: abc pdr
reach: smtbmc yices

[script]
read_slang --top fv_trn_mux -f files.f
prep -top fv_trn_mux

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
rtl = ["rtl/fly_trn_pkg.sv", "rtl/fly_trn_own_if.sv", "rtl/fly_trn_bus_if.sv", "rtl/fly_trn_rd_if.sv",
       "rtl/fly_trn_mon_if.sv", "rtl/fly_trn_mux.sv"]
output("fly_pkg.sv %s" % pkg)
for path in ["../" + path for path in rtl] + ["fv_trn_mux.sv"]:
    output(path)
--pycode-end--

[file files.f]
--pycode-begin--
import os
rtl = ["rtl/fly_trn_pkg.sv", "rtl/fly_trn_own_if.sv", "rtl/fly_trn_bus_if.sv", "rtl/fly_trn_rd_if.sv",
       "rtl/fly_trn_mon_if.sv", "rtl/fly_trn_mux.sv"]
for path in ["fly_pkg.sv"] + rtl + ["fv_trn_mux.sv"]:
    output(os.path.basename(path))
--pycode-end--
