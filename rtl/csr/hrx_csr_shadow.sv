// Shadow bank of the register file, with its part of the address decode.
// Software writes land here and wait for a commit, which copies the whole
// bank into the active one in hrx_csr. We decode a shadow access in its first
// cycle, giving the register image for a read and flagging reserved values in
// a write, and apply the write on the edge that completes the transfer,
// merged by byte strobes with the register's current image.
module hrx_csr_shadow
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic apb_rst_n,

    // Access in its first cycle
    input  logic [HRX_APB_AW-1:0] paddr,
    input  logic [           4:0] pwdata_low,
    input  logic                  pstrb_low,
    input  logic                  decode_aligned,
    output logic                  decode_shadow,
    output logic                  decode_reserved,
    output logic [HRX_APB_DW-1:0] decode_shadow_image,

    // Held transfer, written on the edge that completes it
    input  logic                  apb_write_en,
    input  logic [HRX_APB_AW-1:0] apb_addr_q,
    input  logic [HRX_APB_DW-1:0] apb_wdata_q,
    input  logic [HRX_APB_DW-1:0] apb_wmask,
    output hrx_cfg_t              shadow_cfg_q
);

  // Shadowed configuration
  localparam logic [HRX_APB_AW-1:0] ADDR_MODE = 12'h040;
  localparam logic [HRX_APB_AW-1:0] ADDR_DETECT = 12'h044;
  localparam logic [HRX_APB_AW-1:0] ADDR_LANE_CTRL = 12'h048;
  localparam logic [HRX_APB_AW-1:0] ADDR_FFE_MAIN = 12'h04C;
  localparam logic [HRX_APB_AW-1:0] ADDR_FFE_PRE1 = 12'h050;
  localparam logic [HRX_APB_AW-1:0] ADDR_CDR_KP = 12'h054;
  localparam logic [HRX_APB_AW-1:0] ADDR_CDR_KI = 12'h058;
  localparam logic [HRX_APB_AW-1:0] ADDR_CDR_CTRL = 12'h05C;
  localparam logic [HRX_APB_AW-1:0] ADDR_CDR_PDMASK = 12'h060;
  localparam logic [HRX_APB_AW-1:0] ADDR_ADAPT_CTRL = 12'h064;
  localparam logic [HRX_APB_AW-1:0] ADDR_ADAPT_MU = 12'h068;
  localparam logic [HRX_APB_AW-1:0] ADDR_SEQ_SD = 12'h06C;
  localparam logic [HRX_APB_AW-1:0] ADDR_SEQ_FREQ = 12'h070;
  localparam logic [HRX_APB_AW-1:0] ADDR_SEQ_PHASE = 12'h074;
  localparam logic [HRX_APB_AW-1:0] ADDR_SEQ_ADAPT = 12'h078;
  localparam logic [HRX_APB_AW-1:0] ADDR_SEQ_WATCHDOG = 12'h07C;
  localparam logic [HRX_APB_AW-1:0] ADDR_LOCK_CTRL = 12'h080;
  localparam logic [HRX_APB_AW-1:0] ADDR_LOCK_LIMIT = 12'h084;
  localparam logic [HRX_APB_AW-1:0] ADDR_TS_CTRL = 12'h088;
  localparam logic [HRX_APB_AW-1:0] ADDR_EYE_PI_OFFSET = 12'h08C;
  localparam logic [HRX_APB_AW-1:0] ADDR_EYE_LVL_OFFSET = 12'h090;
  localparam logic [HRX_APB_AW-1:0] ADDR_EYE_CTRL = 12'h094;
  localparam logic [HRX_APB_AW-1:0] ADDR_MON_CTRL = 12'h098;
  localparam logic [HRX_APB_AW-1:0] ADDR_FFE_TAP = 12'h100;
  localparam logic [HRX_APB_AW-1:0] ADDR_LVL_TARGET = 12'h180;

  // First address past the shadows
  localparam logic [HRX_APB_AW-1:0] ADDR_LANE_BASE = 12'h200;

  // Register image of a shadow address
  function automatic logic [HRX_APB_DW-1:0] shadow_image(input hrx_cfg_t cfg,
                                                         input logic [HRX_APB_AW-1:0] addr);
    logic [HRX_APB_DW-1:0] image;
    image = '0;
    unique case (addr)
      ADDR_MODE: image[1:0] = cfg.lane.mode;
      ADDR_DETECT: image[1:0] = cfg.lane.detect;
      ADDR_LANE_CTRL: begin
        image[0] = cfg.lane.precode;
        image[1] = cfg.lane.gray;
        image[15:8] = cfg.lane.lowconf_margin;
      end
      ADDR_FFE_MAIN: begin
        image = hrx_sext(HRX_APB_DW'(cfg.ffe.main_tap), HRX_TAP_W) << 16;
        image[4:0] = cfg.ffe.main_pos;
      end
      ADDR_FFE_PRE1: image = hrx_sext(HRX_APB_DW'(cfg.ffe.pre1_tap), HRX_TAP_W);
      ADDR_CDR_KP: image[4:0] = cfg.cdr.kp;
      ADDR_CDR_KI: image[4:0] = cfg.cdr.ki;
      ADDR_CDR_CTRL: begin
        image[3:0]   = cfg.cdr.acq_gear;
        image[11:8]  = cfg.cdr.slew;
        image[23:16] = cfg.cdr.min_trans;
      end
      ADDR_CDR_PDMASK: image[15:0] = cfg.cdr.pd_mask;
      ADDR_ADAPT_CTRL: begin
        image[0] = cfg.adapt.tiadc_offset_en;
        image[1] = cfg.adapt.tiadc_gain_en;
        image[2] = cfg.adapt.tiadc_skew_en;
        image[3] = cfg.adapt.lvl_en;
        image[4] = cfg.adapt.ffe_en;
        image[5] = cfg.adapt.tgt_en;
        image[8] = cfg.adapt.ffe_sign_sign;
        image[15:12] = cfg.adapt.decim;
      end
      ADDR_ADAPT_MU: begin
        image[3:0]   = cfg.adapt.mu_tiadc;
        image[7:4]   = cfg.adapt.mu_lvl;
        image[11:8]  = cfg.adapt.mu_ffe;
        image[15:12] = cfg.adapt.mu_tgt;
        image[19:16] = cfg.adapt.mu_skew;
        image[23:20] = cfg.adapt.leak;
      end
      ADDR_SEQ_SD: image[15:0] = cfg.seq.sd_debounce;
      ADDR_SEQ_FREQ: image[19:0] = cfg.seq.t_freq;
      ADDR_SEQ_PHASE: image[19:0] = cfg.seq.t_phase;
      ADDR_SEQ_ADAPT: image[19:0] = cfg.seq.t_adapt;
      ADDR_SEQ_WATCHDOG: image[23:0] = cfg.seq.watchdog;
      ADDR_LOCK_CTRL: begin
        image[3:0]   = cfg.seq.lock_window;
        image[7:4]   = cfg.seq.lock_good;
        image[11:8]  = cfg.seq.lock_fail;
        image[23:16] = cfg.seq.lock_err_mag;
        image[27:24] = cfg.seq.lock_margin;
      end
      ADDR_LOCK_LIMIT: image[15:0] = cfg.seq.lock_limit;
      ADDR_TS_CTRL: image[HRX_TS_DELAY_W-1:0] = cfg.ts.ts_pi_delay;
      ADDR_EYE_PI_OFFSET: image = hrx_sext(HRX_APB_DW'(cfg.mon.pi_offset), HRX_PI_W);
      ADDR_EYE_LVL_OFFSET: image = hrx_sext(HRX_APB_DW'(cfg.mon.lvl_offset), HRX_Y_W);
      ADDR_EYE_CTRL: begin
        image[0] = cfg.mon.eye_en;
        image[15:8] = cfg.mon.burst;
        image[31:16] = cfg.mon.dwell;
      end
      ADDR_MON_CTRL: begin
        image[1:0] = cfg.mon.prbs;
        image[2]   = cfg.mon.prbs_raw;
        image[7:4] = cfg.mon.snr_window;
      end
      default: begin
        if (addr[11:7] == ADDR_FFE_TAP[11:7] && int'(addr[6:2]) < HRX_FFE_TAPS) begin
          image = hrx_sext(HRX_APB_DW'(cfg.ffe.tap[addr[6:2]]), HRX_TAP_W);
        end else if (addr[11:6] == ADDR_LVL_TARGET[11:6]) begin
          image = hrx_sext(HRX_APB_DW'(cfg.adapt.target[addr[5:2]]), HRX_TGT_W);
        end
      end
    endcase
    return image;
  endfunction

  // Shadow bank with one register image written back
  function automatic hrx_cfg_t shadow_update(input hrx_cfg_t cfg, input logic [HRX_APB_AW-1:0] addr,
                                             input logic [HRX_APB_DW-1:0] image);
    hrx_cfg_t result;
    result = cfg;
    unique case (addr)
      ADDR_MODE: result.lane.mode = hrx_mode_e'(image[1:0]);
      ADDR_DETECT: result.lane.detect = hrx_detect_e'(image[1:0]);
      ADDR_LANE_CTRL: begin
        result.lane.precode = image[0];
        result.lane.gray = image[1];
        result.lane.lowconf_margin = image[15:8];
      end
      ADDR_FFE_MAIN: begin
        result.ffe.main_pos = image[4:0];
        result.ffe.main_tap = image[24:16];
      end
      ADDR_FFE_PRE1: result.ffe.pre1_tap = image[HRX_TAP_W-1:0];
      ADDR_CDR_KP: result.cdr.kp = image[4:0];
      ADDR_CDR_KI: result.cdr.ki = image[4:0];
      ADDR_CDR_CTRL: begin
        result.cdr.acq_gear = image[3:0];
        result.cdr.slew = image[11:8];
        result.cdr.min_trans = image[23:16];
      end
      ADDR_CDR_PDMASK: result.cdr.pd_mask = image[15:0];
      ADDR_ADAPT_CTRL: begin
        result.adapt.tiadc_offset_en = image[0];
        result.adapt.tiadc_gain_en = image[1];
        result.adapt.tiadc_skew_en = image[2];
        result.adapt.lvl_en = image[3];
        result.adapt.ffe_en = image[4];
        result.adapt.tgt_en = image[5];
        result.adapt.ffe_sign_sign = image[8];
        result.adapt.decim = image[15:12];
      end
      ADDR_ADAPT_MU: begin
        result.adapt.mu_tiadc = image[3:0];
        result.adapt.mu_lvl = image[7:4];
        result.adapt.mu_ffe = image[11:8];
        result.adapt.mu_tgt = image[15:12];
        result.adapt.mu_skew = image[19:16];
        result.adapt.leak = image[23:20];
      end
      ADDR_SEQ_SD: result.seq.sd_debounce = image[15:0];
      ADDR_SEQ_FREQ: result.seq.t_freq = image[19:0];
      ADDR_SEQ_PHASE: result.seq.t_phase = image[19:0];
      ADDR_SEQ_ADAPT: result.seq.t_adapt = image[19:0];
      ADDR_SEQ_WATCHDOG: result.seq.watchdog = image[23:0];
      ADDR_LOCK_CTRL: begin
        result.seq.lock_window = image[3:0];
        result.seq.lock_good = image[7:4];
        result.seq.lock_fail = image[11:8];
        result.seq.lock_err_mag = image[23:16];
        result.seq.lock_margin = image[27:24];
      end
      ADDR_LOCK_LIMIT: result.seq.lock_limit = image[15:0];
      ADDR_TS_CTRL: result.ts.ts_pi_delay = image[HRX_TS_DELAY_W-1:0];
      ADDR_EYE_PI_OFFSET: result.mon.pi_offset = image[HRX_PI_W-1:0];
      ADDR_EYE_LVL_OFFSET: result.mon.lvl_offset = image[HRX_Y_W-1:0];
      ADDR_EYE_CTRL: begin
        result.mon.eye_en = image[0];
        result.mon.burst  = image[15:8];
        result.mon.dwell  = image[31:16];
      end
      ADDR_MON_CTRL: begin
        result.mon.prbs = hrx_prbs_e'(image[1:0]);
        result.mon.prbs_raw = image[2];
        result.mon.snr_window = image[7:4];
      end
      default: begin
        if (addr[11:7] == ADDR_FFE_TAP[11:7] && int'(addr[6:2]) < HRX_FFE_TAPS) begin
          result.ffe.tap[addr[6:2]] = image[HRX_TAP_W-1:0];
        end else if (addr[11:6] == ADDR_LVL_TARGET[11:6]) begin
          result.adapt.target[addr[5:2]] = image[HRX_TGT_W-1:0];
        end
      end
    endcase
    return result;
  endfunction

  logic [4:0] decode_merged_low;
  logic shadow_we;

  // Address decode
  assign decode_shadow_image = shadow_image(shadow_cfg_q, paddr);
  assign decode_merged_low = pstrb_low ? pwdata_low : decode_shadow_image[4:0];

  always_comb begin
    decode_shadow = 1'b0;
    unique case (paddr)
      ADDR_MODE, ADDR_DETECT, ADDR_LANE_CTRL, ADDR_FFE_MAIN, ADDR_FFE_PRE1, ADDR_CDR_KP,
          ADDR_CDR_KI, ADDR_CDR_CTRL, ADDR_CDR_PDMASK, ADDR_ADAPT_CTRL, ADDR_ADAPT_MU,
          ADDR_SEQ_SD, ADDR_SEQ_FREQ, ADDR_SEQ_PHASE, ADDR_SEQ_ADAPT, ADDR_SEQ_WATCHDOG,
          ADDR_LOCK_CTRL, ADDR_LOCK_LIMIT, ADDR_TS_CTRL, ADDR_EYE_PI_OFFSET,
          ADDR_EYE_LVL_OFFSET, ADDR_EYE_CTRL, ADDR_MON_CTRL:
      decode_shadow = 1'b1;
      default: begin
        decode_shadow = (paddr[11:7] == ADDR_FFE_TAP[11:7] && int'(paddr[6:2]) < HRX_FFE_TAPS &&
                         decode_aligned) ||
            (paddr[11:6] == ADDR_LVL_TARGET[11:6] && decode_aligned);
      end
    endcase
  end

  always_comb begin
    decode_reserved = 1'b0;
    unique case (paddr)
      ADDR_MODE: decode_reserved = decode_merged_low[1:0] == 2'd3;
      ADDR_DETECT: decode_reserved = decode_merged_low[1:0] == 2'd3;
      ADDR_FFE_MAIN: decode_reserved = int'(decode_merged_low) >= HRX_FFE_TAPS;
      default: decode_reserved = 1'b0;
    endcase
  end

  // Shadow write
  assign shadow_we = apb_write_en && apb_addr_q >= ADDR_MODE && apb_addr_q < ADDR_LANE_BASE;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      shadow_cfg_q <= hrx_cfg_default(SYMBOLS);
    end else if (shadow_we) begin
      shadow_cfg_q <= shadow_update(
          shadow_cfg_q,
          apb_addr_q,
          (shadow_image(
              shadow_cfg_q, apb_addr_q) & ~apb_wmask) | (apb_wdata_q & apb_wmask)
      );
    end
  end

endmodule
