interface fly_trn_eye_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // step set-up, held from start until done
  logic                                     start;
  logic                                     abort;
  eye_mode_e                                mode;
  field_e                                   field;
  field_e                                   vref_field;
  logic [SP_W-1:0]                          sp;
  logic [RANK_W-1:0]                        rank;
  logic [NUM_CH-1:0]                        chs;
  logic [CODE_W-1:0]                        code_step;
  logic [CODE_W-1:0]                        min_width;
  logic [CODE_W-1:0]                        edge_zeros;
  logic [CODE_W-1:0]                        edge_offset;

  // re-centring: runs at an end of the sweep are cut and each lane gets a read move. A sweep that
  // is not final and passes at an end that can move writes nothing and asks for a wider one.
  logic                                       recenter;
  logic                                       final_sweep;
  logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] rd_dq;

  // a step of two sweeps: the first keeps its results, one code and one vref per channel, and the
  // second writes them with its own, so a step cut before the end of the second writes nothing
  logic                                       keep;
  logic                                       add_kept;

  // one point, when both channels have reported it
  logic                                     pt_valid;
  logic [CODE_W-1:0]                        pt_code;
  logic [CODE_W-1:0]                        pt_vref;
  logic                                     pt_sweep_last;
  logic                                     pt_last;

  // eye finder side
  logic                                     busy;
  logic                                     done;
  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0] vref_best;
  logic [NUM_CH-1:0][CODE_W-1:0]            result;
  logic [NUM_CH-1:0]                        result_ok;

  // ends of a re-centring sweep to move, held from done until the next start
  logic                                     widen_lo;
  logic                                     widen_hi;

  modport ctl(
    output start,
    output abort,
    output mode,
    output field,
    output vref_field,
    output sp,
    output rank,
    output chs,
    output code_step,
    output min_width,
    output edge_zeros,
    output edge_offset,
    output recenter,
    output final_sweep,
    output rd_dq,
    output keep,
    output add_kept,
    output pt_valid,
    output pt_code,
    output pt_vref,
    output pt_sweep_last,
    output pt_last,
    input  busy,
    input  done,
    input  vref_best,
    input  result,
    input  result_ok,
    input  widen_lo,
    input  widen_hi
  );
  modport eye(
    input  start,
    input  abort,
    input  mode,
    input  field,
    input  vref_field,
    input  sp,
    input  rank,
    input  chs,
    input  code_step,
    input  min_width,
    input  edge_zeros,
    input  edge_offset,
    input  recenter,
    input  final_sweep,
    input  rd_dq,
    input  keep,
    input  add_kept,
    input  pt_valid,
    input  pt_code,
    input  pt_vref,
    input  pt_sweep_last,
    input  pt_last,
    output busy,
    output done,
    output vref_best,
    output result,
    output result_ok,
    output widen_lo,
    output widen_hi
  );
endinterface
