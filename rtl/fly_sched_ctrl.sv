module fly_sched_ctrl
  import fly_pkg::*;
#(
    parameter int ESCAPE_RUN = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [          4:0] wr_hi,
    input  logic [          4:0] wr_lo,
    input  logic [  WRQ_IDX_W:0] wr_count,
    input  logic                 hp_rd_ready,
    input  logic                 hp_wr_ready,
    input  logic                 old_rd_ready,
    input  logic                 old_wr_ready,
    input  logic                 rd_ready_any,
    input  logic                 wr_ready_any,
    input  logic                 old_any,
    input  logic                 hp_cas_issued,
    input  logic                 be_cas_issued,
    input  logic                 quiesce_req,
    input  logic                 xfer_idle,
    input  logic [NUM_RANKS-1:0] rank_pd,
    input  logic                 cmd_on_bus,
    output logic                 write_turn,
    output logic                 escape,
    output logic                 drain,
    output logic                 granted
);

  localparam int RUN_W = $clog2(ESCAPE_RUN + 1);

  // read and write turns
  // a promoted or over-age write opens a turn of its own, because streaming
  // reads would keep reloading trtw
  // promoted writes go first, since a high-priority read waits on each of them
  logic write_turn_q;
  logic rd_urgent;
  logic wr_urgent;
  logic to_write;
  logic to_read;

  assign rd_urgent = !hp_wr_ready && (hp_rd_ready || old_rd_ready);
  assign wr_urgent = hp_wr_ready || (!hp_rd_ready && old_wr_ready);
  assign to_write  = wr_ready_any && (hp_wr_ready || (!rd_urgent && (wr_urgent
                  || (5'(wr_count) >= wr_hi) || !rd_ready_any)));
  assign to_read   = !wr_ready_any || (!hp_wr_ready && (hp_rd_ready || (!wr_urgent && (old_rd_ready
                  || ((5'(wr_count) <= wr_lo) && rd_ready_any)))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_turn_q <= 1'b0;
    end else if (write_turn_q) begin
      write_turn_q <= !to_read;
    end else begin
      write_turn_q <= to_write;
    end
  end

  assign write_turn = write_turn_q;

  // age escape after a run of high-priority cas
  logic [RUN_W-1:0] hp_run_q;
  logic [RUN_W-1:0] hp_run_d;
  logic             escape_q;

  always_comb begin
    hp_run_d = hp_run_q;
    if (!old_any || be_cas_issued) begin
      hp_run_d = '0;
    end else if (hp_cas_issued && !escape_q) begin
      hp_run_d = hp_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp_run_q <= '0;
      escape_q <= 1'b0;
    end else begin
      hp_run_q <= hp_run_d;
      escape_q <= hp_run_d == RUN_W'(ESCAPE_RUN);
    end
  end

  assign escape = escape_q;

  // quiesce
  logic granted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
    end else if (!quiesce_req) begin
      granted_q <= 1'b0;
    end else if (xfer_idle && (rank_pd == '0) && !cmd_on_bus) begin
      granted_q <= 1'b1;
    end
  end

  assign granted = granted_q;
  assign drain   = quiesce_req && !granted_q;

endmodule
