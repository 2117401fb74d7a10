package timing_mon_pkg;

  // spacing rules, one per timing field
  localparam int MON_RCD = 0;
  localparam int MON_RP_PB = 1;
  localparam int MON_RP_AB = 2;
  localparam int MON_RAS = 3;
  localparam int MON_RC = 4;
  localparam int MON_RRD = 5;
  localparam int MON_FAW = 6;
  localparam int MON_RTP = 7;
  localparam int MON_WTP = 8;
  localparam int MON_WTR = 9;
  localparam int MON_RTW = 10;
  localparam int MON_CCD = 11;
  localparam int MON_CCDMW = 12;
  localparam int MON_RTRS = 13;
  localparam int MON_PBR2PBR = 14;
  localparam int MON_PBR2ACT = 15;
  localparam int MON_RFC_AB = 16;
  localparam int MON_RFC_PB = 17;
  localparam int MON_XP = 18;
  localparam int MON_CKE = 19;
  localparam int MON_MRR = 20;
  localparam int MON_MRW = 21;
  localparam int MON_XSR = 22;
  localparam int MON_ZQCAL = 23;
  localparam int MON_ZQLAT = 24;

  // data enables against the phy latencies
  localparam int MON_WRLAT = 25;
  localparam int MON_RDDATA_EN = 26;

  // bank and rank state
  localparam int MON_ACT_OPEN = 27;
  localparam int MON_CAS_CLOSED = 28;
  localparam int MON_CAS_ROW = 29;
  localparam int MON_REFPB_OPEN = 30;
  localparam int MON_REFAB_OPEN = 31;
  localparam int MON_SRE_OPEN = 32;
  localparam int MON_POWER_DOWN = 33;
  localparam int MON_SELF_REFRESH = 34;
  localparam int MON_PDX_STATE = 35;
  localparam int MON_SRX_STATE = 36;
  localparam int MON_REFPB_ROUND = 37;

  // initialization and command form
  localparam int MON_DRAM_RESET = 38;
  localparam int MON_ZQ_ORDER = 39;
  localparam int MON_BAD_COMMAND = 40;

  localparam int MON_RULES = 41;

endpackage
