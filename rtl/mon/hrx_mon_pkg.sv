// Register-file port of the lane monitor
package hrx_mon_pkg;

  localparam int HRX_HIST_ADDR_W = 10;
  localparam int HRX_HIST_BIN_W = 8;
  localparam int HRX_HIST_COUNT_W = 32;
  localparam int HRX_SNR_W = 16;

  typedef struct packed {
    logic cnt_snapshot;
    logic cnt_clear;
    logic hist_clear;
    logic hist_addr_write;
    logic [HRX_HIST_ADDR_W-1:0] hist_addr;
    logic hist_read;
  } hrx_mon_req_t;

  typedef struct packed {
    logic hist_valid;
    logic [HRX_HIST_COUNT_W-1:0] hist_data;
  } hrx_mon_rsp_t;

  typedef struct packed {
    logic [63:0] prbs_err;
    logic [63:0] prbs_bits;
    logic [31:0] lowconf;
    logic [31:0] symerr;
    logic prbs_lock;
    logic [HRX_SNR_W-1:0] snr;
    logic [31:0] eye_err;
    logic [31:0] eye_count;
    logic hist_clearing;
    logic [HRX_HIST_ADDR_W-1:0] hist_addr;
    logic eye_done_event;
  } hrx_mon_status_t;

endpackage
