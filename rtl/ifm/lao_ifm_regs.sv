// AXI4-Lite register file of the front end, with shadow settings, tagged apply and stage commands.
module lao_ifm_regs
  import lao_ifm_pkg::*;
#(
    parameter int unsigned NUM_NOTCH = 4,
    parameter int unsigned LOOKAHEAD = 128
) (
    input logic clk,
    input logic rst_n,  // port reset, registered here

    lao_axil_if.slave axil,

    // STAGED SETTINGS AND REQUESTS
    output cfg_t       staged_cfg,
    output stage_cmd_t staged_cmd,
    output logic       apply_go,    // one cycle after the accepted apply
    output logic       command_go,  // one cycle after the accepted stage command
    input  logic       apply_done,
    input  logic       command_done,
    input  logic       snapshot,

    // EVENTS
    input logic                 overrun_event,
    input logic [NUM_NOTCH-1:0] engage_event,
    input logic [NUM_NOTCH-1:0] disengage_event,
    input logic [NUM_NOTCH-1:0] sat_event,
    input logic                 duty_event,
    input logic                 clip_event,

    // WINDOW COUNTS
    input logic [STATW-1:0]                in_power_hold,
    input logic [NUM_NOTCH-1:0][STATW-1:0] sat_hold,
    input logic [STATW-1:0]                hits_hold,
    input logic [STATW-1:0]                pulses_hold,
    input logic [STATW-1:0]                blanked_hold,
    input logic [STATW-1:0]                duty_hold,
    input logic [STATW-1:0]                clip_hold,
    input logic [STATW-1:0]                out_power_hold,

    // LIVE STATE
    input logic                               duty_limited,
    input logic [NUM_NOTCH-1:0]               engaged,
    input logic [NUM_NOTCH-1:0]               frozen,
    input logic [NUM_NOTCH-1:0][ZW-1:0]       zero_re,
    input logic [NUM_NOTCH-1:0][ZW-1:0]       zero_im,
    input logic [NUM_NOTCH-1:0][15:0]         zero_mag,

    output logic irq
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned IRQ_BITS = 7;
  localparam logic [1:0] RESP_OK = 2'b00;
  localparam logic [1:0] RESP_SLV = 2'b10;
  localparam logic [31:0] ID_VALUE = 32'h4C49_464D;
  localparam logic [15:0] VERSION = 16'h0100;

  // word addresses
  localparam logic [9:0] A_ID = 10'h000;
  localparam logic [9:0] A_BUILD = 10'h001;
  localparam logic [9:0] A_CTRL = 10'h002;
  localparam logic [9:0] A_STATUS = 10'h003;
  localparam logic [9:0] A_IRQ_STATUS = 10'h004;
  localparam logic [9:0] A_IRQ_ENABLE = 10'h005;
  localparam logic [9:0] A_STICKY = 10'h006;
  localparam logic [9:0] A_OVERRUN = 10'h007;
  localparam logic [9:0] A_NOTCH_CFG = 10'h010;
  localparam logic [9:0] A_NOTCH_THR = 10'h011;
  localparam logic [9:0] A_NOTCH_COUNT = 10'h012;
  localparam logic [9:0] A_SEED_RE = 10'h013;
  localparam logic [9:0] A_SEED_IM = 10'h014;
  localparam logic [9:0] A_STAGE_CMD = 10'h015;
  localparam logic [9:0] A_BLANK_CFG = 10'h018;
  localparam logic [9:0] A_BLANK_THR = 10'h019;
  localparam logic [9:0] A_BLANK_WIN = 10'h01A;
  localparam logic [9:0] A_DUTY_CFG = 10'h01B;
  localparam logic [9:0] A_OUT_GAIN = 10'h020;
  localparam logic [9:0] A_STAT_CFG = 10'h021;
  localparam logic [9:0] A_SNAP_SEQ = 10'h040;
  localparam logic [9:0] A_SNAP_SAT = 10'h048;
  localparam logic [9:0] A_STAGE = 10'h080;

  // SHADOW REGISTERS
  // Fields are stored as written and clamped only when they are staged.
  localparam int unsigned S_NOTCH_CFG = 0;
  localparam int unsigned S_NOTCH_THR = 1;
  localparam int unsigned S_NOTCH_COUNT = 2;
  localparam int unsigned S_SEED_RE = 3;
  localparam int unsigned S_SEED_IM = 4;
  localparam int unsigned S_BLANK_CFG = 5;
  localparam int unsigned S_BLANK_THR = 6;
  localparam int unsigned S_BLANK_WIN = 7;
  localparam int unsigned S_DUTY_CFG = 8;
  localparam int unsigned S_OUT_GAIN = 9;
  localparam int unsigned S_STAT_CFG = 10;
  localparam int unsigned NUM_SHADOW = 11;

  // field masks, reset values and word addresses, entry S_x at index x
  localparam logic [NUM_SHADOW-1:0][31:0] SHADOW_MASK = {
    32'h0000_001F,  // STAT_CFG
    32'h0000_1FFF,  // OUT_GAIN
    32'h01FF_FF1F,  // DUTY_CFG
    32'h0FFF_007F,  // BLANK_WIN
    32'h0000_FFFF,  // BLANK_THR
    32'h000F_F1F3,  // BLANK_CFG
    32'h000F_FFFF,  // SEED_IM
    32'h000F_FFFF,  // SEED_RE
    32'hFFFF_FFFF,  // NOTCH_COUNT
    32'hFFFF_FFFF,  // NOTCH_THR
    32'h070F_1F0F   // NOTCH_CFG
  };

  localparam logic [NUM_SHADOW-1:0][31:0] SHADOW_RESET = {
    32'h0000_0010,
    32'h0000_0D80,
    32'h0040_0010,
    32'h0070_0070,
    32'h0000_1000,
    32'h0005_00C1,
    32'h0000_0000,
    32'h0000_0000,
    32'h1000_0400,
    32'h8000_C000,
    32'h0004_0F06 | (32'(NUM_NOTCH) << 24)
  };

  localparam logic [NUM_SHADOW-1:0][9:0] SHADOW_ADDR = {
    A_STAT_CFG,
    A_OUT_GAIN,
    A_DUTY_CFG,
    A_BLANK_WIN,
    A_BLANK_THR,
    A_BLANK_CFG,
    A_SEED_IM,
    A_SEED_RE,
    A_NOTCH_COUNT,
    A_NOTCH_THR,
    A_NOTCH_CFG
  };

  function automatic logic [31:0] clamp(input logic [31:0] v, input logic [31:0] lo,
                                        input logic [31:0] hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  // ADDRESS DECODE
  function automatic logic mapped(input logic [9:0] a);
    if (a <= A_OVERRUN) return 1'b1;
    if (a >= A_NOTCH_CFG && a <= A_STAGE_CMD) return 1'b1;
    if (a >= A_BLANK_CFG && a <= A_DUTY_CFG) return 1'b1;
    if (a == A_OUT_GAIN || a == A_STAT_CFG) return 1'b1;
    if (a >= A_SNAP_SEQ && a < A_SNAP_SAT + 10'(NUM_NOTCH)) return 1'b1;
    if (a >= A_STAGE && a < A_STAGE + 10'(4 * NUM_NOTCH) && a[1:0] != 2'd3) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  logic unit_rst_n;
  logic port_open;

  lao_reset u_reset (
      .clk,
      .rst_n_in(rst_n),
      .rst_n   (unit_rst_n),
      .port_open
  );

  // WRITE CHANNEL
  // Address and data are taken independently. The write is accepted in the cycle in which the later
  // of the two is taken. The handshake outputs are flops gated by port_open, which comes from the
  // reset stages, so they close in the cycle after the port reset is first sampled low.
  logic              aw_open;
  logic              w_open;
  logic              aw_held;
  logic              w_held;
  logic              aw_fire;
  logic              w_fire;
  logic              b_fire;
  logic              bvalid_q;
  logic [ADDR_W-1:2] aw_addr_q;
  logic [      31:0] w_data_q;
  logic [       3:0] w_strb_q;
  logic [ADDR_W-1:2] accept_addr;
  logic [      31:0] accept_data;
  logic [       3:0] accept_strb;
  logic              write_busy;
  logic              write_busy_next;
  logic              aw_held_next;
  logic              w_held_next;
  logic              write_accept;
  logic              write_s1;
  logic              write_s2;
  logic [ADDR_W-1:2] write_addr;
  logic [      31:0] write_data;
  logic [       3:0] write_strb;
  logic              write_refused;  // CTRL or STAGE_CMD write answered SLVERR
  logic              write_err;
  logic [       9:0] write_word;
  logic [      31:0] write_bits;  // data masked by strobes
  logic [      31:0] write_bytes;

  assign axil.awready = aw_open && port_open;
  assign axil.wready  = w_open && port_open;
  assign axil.bvalid  = bvalid_q && port_open;

  assign aw_fire      = axil.awvalid && axil.awready;
  assign w_fire       = axil.wvalid && axil.wready;
  assign b_fire       = axil.bvalid && axil.bready;
  assign write_accept = (aw_held || aw_fire) && (w_held || w_fire);
  assign accept_addr  = aw_held ? aw_addr_q : axil.awaddr[ADDR_W-1:2];
  assign accept_data  = w_held ? w_data_q : axil.wdata;
  assign accept_strb  = w_held ? w_strb_q : axil.wstrb;

  assign write_busy_next = write_accept || (write_busy && !b_fire);
  assign aw_held_next    = !write_accept && (aw_held || aw_fire);
  assign w_held_next     = !write_accept && (w_held || w_fire);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      aw_open    <= 1'b0;
      w_open     <= 1'b0;
      aw_held    <= 1'b0;
      w_held     <= 1'b0;
      write_busy <= 1'b0;
      write_s1   <= 1'b0;
      write_s2   <= 1'b0;
      bvalid_q   <= 1'b0;
    end else begin
      aw_held    <= aw_held_next;
      w_held     <= w_held_next;
      write_busy <= write_busy_next;
      aw_open    <= port_open && !write_busy_next && !aw_held_next;
      w_open     <= port_open && !write_busy_next && !w_held_next;
      write_s1   <= write_accept;
      write_s2   <= write_s1;
      if (!port_open) bvalid_q <= 1'b0;
      else if (write_s2) bvalid_q <= 1'b1;
      else if (b_fire) bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) aw_addr_q <= axil.awaddr[ADDR_W-1:2];
    if (w_fire) begin
      w_data_q <= axil.wdata;
      w_strb_q <= axil.wstrb;
    end
    if (write_accept) begin
      write_addr <= accept_addr;
      write_data <= accept_data;
      write_strb <= accept_strb;
    end
    if (write_s1) begin
      write_word  <= write_addr;
      write_bytes <= byte_mask(write_strb);
      write_bits  <= write_data & byte_mask(write_strb);
      write_err   <= !mapped(write_addr) || write_refused;
    end
    if (write_s2) axil.bresp <= write_err ? RESP_SLV : RESP_OK;
  end

  // Register writes land at the end of the second cycle after acceptance, at the edge at which the
  // read pipeline samples the registers, so a read accepted with a write sees the old value.
  logic write_now;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_sticky;
  logic wr_overrun;

  assign write_now     = write_s2 && !write_err;
  assign wr_irq_status = write_now && write_word == A_IRQ_STATUS;
  assign wr_irq_enable = write_now && write_word == A_IRQ_ENABLE;
  assign wr_sticky     = write_now && write_word == A_STICKY;
  assign wr_overrun    = write_now && write_word == A_OVERRUN;

  // APPLY AND STAGE COMMAND
  // Both are decided at acceptance, so the pending bits read set from the next edge and the tag can
  // reach the input stage in time for a sample three edges later. The staged copies are taken one
  // cycle later from the registered write, which keeps the wide enables off the port paths. No
  // shadow write lands in that cycle, because writes are accepted one at a time.
  logic                       apply_pending;
  logic                       command_pending;
  logic                       whole;
  logic                       ctrl_access;
  logic                       cmd_access;
  logic                       apply_take;
  logic                       command_take;
  logic                       cmd_ok;
  logic [                2:0] cmd_op;
  logic [                1:0] cmd_stage;
  logic [NUM_SHADOW-1:0][31:0] shadow;
  cfg_t                        shadow_cfg;

  assign whole        = &accept_strb;
  assign ctrl_access  = accept_addr == A_CTRL;
  assign cmd_access   = accept_addr == A_STAGE_CMD;
  assign cmd_op       = accept_data[6:4];
  assign cmd_stage    = accept_data[1:0];
  assign cmd_ok       = whole && !command_pending && cmd_op >= 3'd1 && cmd_op <= 3'd4 &&
                        32'(cmd_stage) < NUM_NOTCH;
  assign apply_take   = write_accept && ctrl_access && whole && accept_data[0] && !apply_pending;
  assign command_take = write_accept && cmd_access && cmd_ok;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      apply_pending   <= 1'b0;
      command_pending <= 1'b0;
      apply_go        <= 1'b0;
      command_go      <= 1'b0;
      staged_cfg      <= cfg_reset(NUM_NOTCH, LOOKAHEAD);
      staged_cmd      <= '{stage: '0, op: CMD_NONE, seed_re: '0, seed_im: '0};
    end else begin
      apply_go   <= apply_take;
      command_go <= command_take;
      if (apply_take) apply_pending <= 1'b1;
      else if (apply_done) apply_pending <= 1'b0;
      if (command_take) command_pending <= 1'b1;
      else if (command_done) command_pending <= 1'b0;
      if (apply_go) staged_cfg <= shadow_cfg;
      if (command_go) begin
        staged_cmd <= '{stage: write_data[1:0], op: cmd_op_e'(write_data[6:4]),
                        seed_re: shadow[S_SEED_RE][ZW-1:0], seed_im: shadow[S_SEED_IM][ZW-1:0]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      write_refused <= (ctrl_access && (!whole || (accept_data[0] && apply_pending))) ||
                       (cmd_access && !cmd_ok);
    end
  end

  for (genvar s = 0; s < NUM_SHADOW; s++) begin : g_shadow
    localparam logic [31:0] MASK = SHADOW_MASK[s];
    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        shadow[s] <= SHADOW_RESET[s];
      end else if (write_now && write_word == SHADOW_ADDR[s]) begin
        shadow[s] <= (shadow[s] & ~(write_bytes & MASK)) | (write_bits & MASK);
      end
    end
  end

  // CLAMPED SETTINGS
  always_comb begin
    shadow_cfg.notch.pole_shift  = 4'(clamp(32'(shadow[S_NOTCH_CFG][3:0]), 2, 10));
    shadow_cfg.notch.step_shift  = 5'(clamp(32'(shadow[S_NOTCH_CFG][12:8]), 8, 20));
    shadow_cfg.notch.pulse_shift = shadow[S_NOTCH_CFG][19:16];
    shadow_cfg.notch.stages      = 3'(clamp(32'(shadow[S_NOTCH_CFG][26:24]), 0, NUM_NOTCH));
    shadow_cfg.notch.on_thr      = shadow[S_NOTCH_THR][15:0];
    shadow_cfg.notch.off_thr     = shadow[S_NOTCH_THR][31:16];
    shadow_cfg.notch.eng_count   = 16'(clamp(32'(shadow[S_NOTCH_COUNT][15:0]), 1, 65535));
    shadow_cfg.notch.dis_count   = 16'(clamp(32'(shadow[S_NOTCH_COUNT][31:16]), 1, 65535));
    shadow_cfg.blank.enable      = shadow[S_BLANK_CFG][0];
    shadow_cfg.blank.fixed       = shadow[S_BLANK_CFG][1];
    shadow_cfg.blank.floor_shift = 5'(clamp(32'(shadow[S_BLANK_CFG][8:4]), 4, 16));
    shadow_cfg.blank.ratio       = shadow[S_BLANK_CFG][19:12];
    shadow_cfg.blank.thr         = shadow[S_BLANK_THR][15:0];
    shadow_cfg.blank.pre         = PREW'(clamp(32'(shadow[S_BLANK_WIN][6:0]), 0, LOOKAHEAD - 1));
    shadow_cfg.blank.post        = shadow[S_BLANK_WIN][27:16];
    shadow_cfg.blank.duty_shift  = 5'(clamp(32'(shadow[S_DUTY_CFG][4:0]), 8, 16));
    shadow_cfg.blank.duty_max    = DUTYW'(clamp(32'(shadow[S_DUTY_CFG][24:8]), 0, 65536));
    shadow_cfg.gain.mant         = shadow[S_OUT_GAIN][7:0];
    shadow_cfg.gain.shift        = 5'(clamp(32'(shadow[S_OUT_GAIN][12:8]), 7, 20));
    shadow_cfg.stat_shift        = 5'(clamp(32'(shadow[S_STAT_CFG][4:0]), 8, 16));
  end

  // STATUS, INTERRUPTS AND OVERRUN COUNT
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [IRQ_BITS-1:0] irq_set;
  logic [         3:0] sticky;
  logic [         3:0] sticky_set;
  logic [        31:0] overrun_count;
  logic [        31:0] overrun_base;
  logic                overrun_late;

  // The input stage reports a drop in the cycle after its edge, and the drop is counted one edge
  // later still. A write accepted at the edge of the drop then lands together with it, so the
  // drop is kept, as it is for a W1C of the overrun flags.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) overrun_late <= 1'b0;
    else overrun_late <= overrun_event;
  end

  assign irq_set = {
    snapshot,
    |sat_event,
    overrun_late,
    clip_event,
    duty_event,
    |disengage_event,
    |engage_event
  };
  assign sticky_set = {duty_event, clip_event, |sat_event, overrun_late};
  assign overrun_base = wr_overrun ? 32'h0 : overrun_count;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      irq_status    <= '0;
      irq_enable    <= '0;
      sticky        <= '0;
      overrun_count <= '0;
      irq           <= 1'b0;
    end else begin
      if (wr_irq_enable) begin
        irq_enable <= (irq_enable & ~write_bytes[IRQ_BITS-1:0]) | write_bits[IRQ_BITS-1:0];
      end
      irq_status <= (irq_status & ~(wr_irq_status ? write_bits[IRQ_BITS-1:0] : '0)) |
                    irq_set;
      sticky <= (sticky & ~(wr_sticky ? write_bits[3:0] : 4'h0)) | sticky_set;
      overrun_count <= overrun_base + 32'(overrun_late && overrun_base != '1);
      irq <= |(irq_status & irq_enable);
    end
  end

  // SNAPSHOTS
  // The output stage pulses snapshot in the cycle after the window-end sample leaves, once its own
  // counts are complete. The holds of the other units have been stable since that sample passed
  // them and stay so for far longer than the pipeline, so all counts are loaded at once.
  logic [STATW-1:0]                snap_seq;
  logic [STATW-1:0]                snap_in_power;
  logic [STATW-1:0]                snap_out_power;
  logic [STATW-1:0]                snap_clip;
  logic [STATW-1:0]                snap_hits;
  logic [STATW-1:0]                snap_pulses;
  logic [STATW-1:0]                snap_blanked;
  logic [STATW-1:0]                snap_duty;
  logic [NUM_NOTCH-1:0][STATW-1:0] snap_sat;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      snap_seq       <= '0;
      snap_in_power  <= '0;
      snap_out_power <= '0;
      snap_clip      <= '0;
      snap_hits      <= '0;
      snap_pulses    <= '0;
      snap_blanked   <= '0;
      snap_duty      <= '0;
      snap_sat       <= '0;
    end else if (snapshot) begin
      snap_seq       <= snap_seq + 1'b1;
      snap_in_power  <= in_power_hold;
      snap_out_power <= out_power_hold;
      snap_clip      <= clip_hold;
      snap_hits      <= hits_hold;
      snap_pulses    <= pulses_hold;
      snap_blanked   <= blanked_hold;
      snap_duty      <= duty_hold;
      snap_sat       <= sat_hold;
    end
  end

  // READ CHANNEL
  logic              ar_open;
  logic              ar_fire;
  logic              r_fire;
  logic              rvalid_q;
  logic              read_busy;
  logic              read_busy_next;
  logic              read_s1;
  logic              read_s2;
  logic              read_s3;
  logic [ADDR_W-1:2] read_addr;
  logic [       9:0] read_word_addr;
  logic              read_err;
  logic [      31:0] read_value;
  logic [      31:0] read_data;

  assign axil.arready = ar_open && port_open;
  assign axil.rvalid  = rvalid_q && port_open;

  assign ar_fire        = axil.arvalid && axil.arready;
  assign r_fire         = axil.rvalid && axil.rready;
  assign read_busy_next = ar_fire || (read_busy && !r_fire);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ar_open   <= 1'b0;
      read_busy <= 1'b0;
      read_s1   <= 1'b0;
      read_s2   <= 1'b0;
      read_s3   <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      read_busy <= read_busy_next;
      ar_open   <= port_open && !read_busy_next;
      read_s1   <= ar_fire;
      read_s2   <= read_s1;
      read_s3   <= read_s2;
      if (!port_open) rvalid_q <= 1'b0;
      else if (read_s3) rvalid_q <= 1'b1;
      else if (r_fire) rvalid_q <= 1'b0;
    end
  end

  // LIVE STAGE REGISTERS
  // A read of STAGE_Z_RE takes the imaginary part of the same cycle for a later STAGE_Z_IM read.
  logic [NUM_NOTCH-1:0][ZW-1:0] z_im_capture;
  logic [           1:0]        read_stage;
  logic                         z_re_read;

  assign read_stage = read_word_addr[3:2];
  assign z_re_read  = read_s2 && mapped(read_word_addr) && read_word_addr >= A_STAGE &&
                      read_word_addr[1:0] == 2'd0;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      z_im_capture <= '0;
    end else begin
      for (int k = 0; k < NUM_NOTCH; k++) begin
        if (z_re_read && read_stage == 2'(k)) z_im_capture[k] <= zero_im[k];
      end
    end
  end

  // REGISTER READ
  logic [31:0] build_word;
  logic [31:0] status_word;
  logic [ 3:0] engaged_word;
  logic [ 3:0] frozen_word;

  assign engaged_word = 4'(engaged);
  assign frozen_word  = 4'(frozen);
  assign build_word   = {VERSION, 8'(LOOKAHEAD), 5'h0, 3'(NUM_NOTCH)};
  assign status_word  = {16'h0, frozen_word, engaged_word, 5'h0, duty_limited, command_pending,
                         apply_pending};

  always_comb begin
    read_value = 32'h0;
    case (read_word_addr)
      A_ID:          read_value = ID_VALUE;
      A_BUILD:       read_value = build_word;
      A_STATUS:      read_value = status_word;
      A_IRQ_STATUS:  read_value = 32'(irq_status);
      A_IRQ_ENABLE:  read_value = 32'(irq_enable);
      A_STICKY:      read_value = 32'(sticky);
      A_OVERRUN:     read_value = overrun_count;
      A_NOTCH_CFG:   read_value = shadow[S_NOTCH_CFG];
      A_NOTCH_THR:   read_value = shadow[S_NOTCH_THR];
      A_NOTCH_COUNT: read_value = shadow[S_NOTCH_COUNT];
      A_SEED_RE:     read_value = shadow[S_SEED_RE];
      A_SEED_IM:     read_value = shadow[S_SEED_IM];
      A_BLANK_CFG:   read_value = shadow[S_BLANK_CFG];
      A_BLANK_THR:   read_value = shadow[S_BLANK_THR];
      A_BLANK_WIN:   read_value = shadow[S_BLANK_WIN];
      A_DUTY_CFG:    read_value = shadow[S_DUTY_CFG];
      A_OUT_GAIN:    read_value = shadow[S_OUT_GAIN];
      A_STAT_CFG:    read_value = shadow[S_STAT_CFG];
      A_SNAP_SEQ:    read_value = snap_seq;
      A_SNAP_SEQ + 10'd1: read_value = snap_in_power;
      A_SNAP_SEQ + 10'd2: read_value = snap_out_power;
      A_SNAP_SEQ + 10'd3: read_value = snap_clip;
      A_SNAP_SEQ + 10'd4: read_value = snap_hits;
      A_SNAP_SEQ + 10'd5: read_value = snap_pulses;
      A_SNAP_SEQ + 10'd6: read_value = snap_blanked;
      A_SNAP_SEQ + 10'd7: read_value = snap_duty;
      default: begin
        for (int k = 0; k < NUM_NOTCH; k++) begin
          if (read_word_addr == A_SNAP_SAT + 10'(k)) read_value = snap_sat[k];
          if (read_word_addr == A_STAGE + 10'(4 * k)) read_value = 32'(signed'(zero_re[k]));
          if (read_word_addr == A_STAGE + 10'(4 * k + 1)) begin
            read_value = 32'(signed'(z_im_capture[k]));
          end
          if (read_word_addr == A_STAGE + 10'(4 * k + 2)) begin
            read_value = {zero_mag[k], 14'h0, frozen[k], engaged[k]};
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (ar_fire) read_addr <= axil.araddr[ADDR_W-1:2];
    if (read_s1) read_word_addr <= read_addr;
    if (read_s2) begin
      read_err  <= !mapped(read_word_addr);
      read_data <= mapped(read_word_addr) ? read_value : 32'h0;
    end
    if (read_s3) begin
      axil.rresp <= read_err ? RESP_SLV : RESP_OK;
      axil.rdata <= read_data;
    end
  end

endmodule
