interface fly_trn_stat_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // sequencer
  logic                                               busy;
  logic                                               trk_busy;
  logic                                               window;
  logic                                               fc_busy;
  step_e                                              step;
  logic [RANK_W-1:0]                                  rank;
  logic [NUM_ERR-1:0]                                 ctl_err;
  logic [NUM_EV-1:0]                                  ctl_ev;

  // eye finder, results of the last step
  logic [NUM_ERR-1:0]                                 eye_err;
  logic [NUM_CH-1:0][LANES-1:0]                       eye_err_lane;
  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0]           eye_width;
  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0]           eye_vref;

  // tracker
  logic [NUM_ERR-1:0]                                 trk_err;
  logic [NUM_EV-1:0]                                  trk_ev;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CNT_W-1:0] trk_count;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]                   trk_sr;

  // code store
  logic [SP_W-1:0]                                    active_sp;
  logic                                               fill_busy;

  modport ctl(
    output busy,
    output trk_busy,
    output window,
    output fc_busy,
    output step,
    output rank,
    output ctl_err,
    output ctl_ev
  );
  modport eye(
    output eye_err,
    output eye_err_lane,
    output eye_width,
    output eye_vref
  );
  modport track(
    output trk_err,
    output trk_ev,
    output trk_count,
    output trk_sr
  );
  modport store(
    output active_sp,
    output fill_busy
  );
  modport regs(
    input busy,
    input trk_busy,
    input window,
    input fc_busy,
    input step,
    input rank,
    input ctl_err,
    input ctl_ev,
    input eye_err,
    input eye_err_lane,
    input eye_width,
    input eye_vref,
    input trk_err,
    input trk_ev,
    input trk_count,
    input trk_sr,
    input active_sp,
    input fill_busy
  );
endinterface
