module fly_regs_tim
  import fly_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // register write, decoded and checked against the write rules by the caller
  input  logic                  access,
  input  logic                  write,
  input  logic [      SP_W-1:0] bank,
  input  logic [           3:0] word,
  input  logic [APB_DATA_W-1:0] wdata,
  output logic [APB_DATA_W-1:0] rdata,
  output logic                  mapped,
  output logic                  refused,

  // write rules
  input logic traffic_en,
  input logic cfg_hold,
  input logic seq_idle,

  // set point swap
  input  logic               swap_valid,
  input  logic    [SP_W-1:0] swap_sp,
  output logic    [SP_W-1:0] active_sp,
  output timing_t            tim
);

  localparam int WORD_W = 32;

  // test-plan profile, set point 0
  localparam timing_t TIM_RESET = '{
    rcd: 8'd10,
    rp_pb: 8'd10,
    rp_ab: 8'd12,
    ras: 8'd23,
    rc: 8'd33,
    rrd: 8'd4,
    faw: 8'd22,
    rtp: 8'd4,
    wtp: 8'd16,
    wtr: 8'd14,
    rtw: 8'd10,
    ccd: 8'd2,
    ccdmw: 8'd8,
    rtrs: 8'd3,
    pbr2pbr: 8'd48,
    pbr2act: 8'd4,
    xp: 8'd4,
    cke: 8'd4,
    mrr: 8'd4,
    mrw: 8'd5,
    rfc_ab: 10'd150,
    rfc_pb: 10'd75,
    xsr: 10'd154,
    zqcal: 10'd534,
    zqlat: 8'd16,
    rddata_en: 8'd8,
    wrlat: 8'd5,
    rdlat: 8'd4,
    refi: 16'd2082,
    refi_pb: 16'd260,
    d_rcd: 4'd1,
    d_ras: 4'd1,
    d_rp: 4'd1,
    d_rc: 4'd1,
    d_rrd: 4'd1
  };

  timing_t              bank_q     [NUM_SP];
  logic    [  SP_W-1:0] active_q;
  timing_t              tim_q;
  logic                 bank_ok;
  logic                 word_ok;
  logic                 allowed;
  timing_t              selected;
  timing_t              active_tim;
  timing_t              swap_tim;
  logic    [WORD_W-1:0] word_data;

  // register word of a bank
  function automatic logic [WORD_W-1:0] read_word(timing_t t, logic [3:0] index);
    logic [WORD_W-1:0] value;
    value = '0;
    unique case (index)
      4'd0:    value = {t.ras, t.rp_ab, t.rp_pb, t.rcd};
      4'd1:    value = {t.rtp, t.faw, t.rrd, t.rc};
      4'd2:    value = {t.ccd, t.rtw, t.wtr, t.wtp};
      4'd3:    value = {t.pbr2act, t.pbr2pbr, t.rtrs, t.ccdmw};
      4'd4:    value = {t.mrw, t.mrr, t.cke, t.xp};
      4'd5:    value = {6'd0, t.rfc_pb, 6'd0, t.rfc_ab};
      4'd6:    value = {6'd0, t.zqcal, 6'd0, t.xsr};
      4'd7:    value = {t.rdlat, t.wrlat, t.rddata_en, t.zqlat};
      4'd8:    value = {t.refi_pb, t.refi};
      4'd9:    value = {12'd0, t.d_rrd, t.d_rc, t.d_rp, t.d_ras, t.d_rcd};
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic timing_t write_word(timing_t t, logic [3:0] index, logic [WORD_W-1:0] d);
    timing_t value;
    value = t;
    unique case (index)
      4'd0:    {value.ras, value.rp_ab, value.rp_pb, value.rcd} = d;
      4'd1:    {value.rtp, value.faw, value.rrd, value.rc} = d;
      4'd2:    {value.ccd, value.rtw, value.wtr, value.wtp} = d;
      4'd3:    {value.pbr2act, value.pbr2pbr, value.rtrs, value.ccdmw} = d;
      4'd4:    {value.mrw, value.mrr, value.cke, value.xp} = d;
      4'd5: begin
        value.rfc_ab = d[9:0];
        value.rfc_pb = d[25:16];
      end
      4'd6: begin
        value.xsr   = d[9:0];
        value.zqcal = d[25:16];
      end
      4'd7:    {value.rdlat, value.wrlat, value.rddata_en, value.zqlat} = d;
      4'd8:    {value.refi_pb, value.refi} = d;
      4'd9:    {value.d_rrd, value.d_rc, value.d_rp, value.d_ras, value.d_rcd} = d[19:0];
      default: value = t;
    endcase
    return value;
  endfunction

  // decode and write rules
  assign bank_ok = (int'(bank) < NUM_SP);
  assign word_ok = (int'(word) < TBANK_WORDS);
  assign mapped  = bank_ok && word_ok;
  assign allowed = (bank == active_q) ? !traffic_en : (cfg_hold && seq_idle);
  assign refused = mapped && write && !allowed;

  // bank muxes, written out so no index passes the third bank
  always_comb begin
    selected   = bank_q[0];
    active_tim = bank_q[0];
    swap_tim   = bank_q[0];
    for (int b = 1; b < NUM_SP; b++) begin
      if (int'(bank) == b) begin
        selected = bank_q[b];
      end
      if (int'(active_q) == b) begin
        active_tim = bank_q[b];
      end
      if (int'(swap_sp) == b) begin
        swap_tim = bank_q[b];
      end
    end
  end

  assign word_data = read_word(selected, word);
  assign rdata     = mapped ? word_data : '0;

  // banks
  for (genvar b = 0; b < NUM_SP; b++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_q[b] <= TIM_RESET;
      end else if (access && write && mapped && (int'(bank) == b)) begin
        bank_q[b] <= write_word(bank_q[b], word, wdata);
      end
    end
  end

  // active set point and timing mux
  // swap_valid comes late from the pick stage, so it only selects between two
  // banks already muxed from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      tim_q    <= TIM_RESET;
    end else if (swap_valid) begin
      active_q <= swap_sp;
      tim_q    <= swap_tim;
    end else begin
      tim_q <= active_tim;
    end
  end

  assign active_sp = active_q;
  assign tim       = tim_q;

endmodule
