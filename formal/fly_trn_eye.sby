[tasks]
rd
wr
two
stall
ca
cs
edge
rc
rc_stall

[options]
mode bmc
rd: depth 28
wr: depth 25
two: depth 26
stall: depth 24
ca: depth 28
cs: depth 18
edge: depth 20
rc: depth 28
rc_stall: depth 28

[engines]
abc bmc3

[script]
rd: read_slang --top fv_trn_eye -G FIELD=6 -G VREF_FIELD=5 -G CODES=3 -G CHS=2 -f files.f
wr: read_slang --top fv_trn_eye -G FIELD=7 -G VREF_FIELD=9 -G CODES=3 -G CHS=1 -f files.f
two: read_slang --top fv_trn_eye -G FIELD=7 -G VREF_FIELD=9 -G CODES=2 -G CHS=3 -f files.f
stall: read_slang --top fv_trn_eye -G FIELD=7 -G VREF_FIELD=9 -G CODES=2 -G CHS=3 -G STALL=1 -f files.f
ca: read_slang --top fv_trn_eye -G FIELD=0 -G VREF_FIELD=8 -f files.f
cs: read_slang --top fv_trn_eye -G FIELD=1 -G VREF_FIELD=15 -f files.f
edge: read_slang --top fv_trn_eye -G EDGE=1 -f files.f
rc: read_slang --top fv_trn_eye -G RECENTER=1 -G CODES=4 -G CHS=2 -f files.f
rc_stall: read_slang --top fv_trn_eye -G RECENTER=1 -G CODES=3 -G CHS=3 -G STALL=1 -f files.f
prep -top fv_trn_eye

[files]
--pycode-begin--
import os
pkg = os.environ.get("FV_PKG", "../rtl/fly_pkg.sv")
output("fly_pkg.sv %s" % pkg)
for path in ["fly_trn_eye_if.sv", "fly_trn_res_if.sv", "fly_trn_code_if.sv", "fly_trn_stat_if.sv",
             "fly_trn_eye_bit.sv", "fly_trn_eye_wr.sv", "fly_trn_eye.sv"]:
    output("../rtl/" + path)
output("sva/fly_trn_eye_ref.sv")
output("fv_trn_eye.sv")
--pycode-end--

[file fly_trn_pkg.sv]
--pycode-begin--
# three-bit codes and two bits per lane
sizes = {"CODE_W": 3, "LANE_DQ": 1}
for line in open("../rtl/fly_trn_pkg.sv"):
    for name, value in sizes.items():
        if line.strip().startswith("localparam int %s = " % name):
            line = "  localparam int %s = %d;\n" % (name, value)
    output(line.rstrip("\n"))
--pycode-end--

[file files.f]
fly_pkg.sv
fly_trn_pkg.sv
fly_trn_eye_if.sv
fly_trn_res_if.sv
fly_trn_code_if.sv
fly_trn_stat_if.sv
fly_trn_eye_bit.sv
fly_trn_eye_wr.sv
fly_trn_eye.sv
fly_trn_eye_ref.sv
fv_trn_eye.sv
