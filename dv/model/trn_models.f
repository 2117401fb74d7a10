dv/model/trn_phy_pkg.sv
dv/model/lpddr4_dev.sv
dv/model/trn_phy_model.sv
dv/model/trn_phy_env.sv
