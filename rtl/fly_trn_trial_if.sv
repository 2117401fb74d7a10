interface fly_trn_trial_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // the swept code that replaces a field of one rank on the phy outputs during a sweep
  logic              valid;
  logic [RANK_W-1:0] rank;
  field_e            field;
  logic [CODE_W-1:0] code;
  logic              vref_valid;
  logic [CODE_W-1:0] vref;
  logic                          ca_hold;
  logic [NUM_CH-1:0][CODE_W-1:0] ca_code;

  modport ctl(
    output valid,
    output rank,
    output field,
    output code,
    output vref_valid,
    output vref,
    output ca_hold,
    output ca_code
  );
  modport store(
    input valid,
    input rank,
    input field,
    input code,
    input vref_valid,
    input vref,
    input ca_hold,
    input ca_code
  );
endinterface
