module cvy_csr_cmd (
    clk,
    rst_n,
    wr_en,
    addr,
    wdata,
    strb,
    rd_hit,
    rd_data,
    tbl_busy,
    st_busy,
    cmd_valid,
    cmd_done,
    csr_tbl_valid,
    lkp_tbl_ready,
    csr_tbl_op,
    csr_tbl_target,
    csr_tbl_index,
    csr_tbl_key,
    csr_tbl_mask,
    csr_tbl_action,
    lkp_tbl_done,
    lkp_tbl_rd_valid,
    lkp_tbl_rd_key,
    lkp_tbl_rd_mask,
    lkp_tbl_rd_action,
    csr_st_valid,
    sta_st_ready,
    csr_st_op,
    csr_st_index,
    csr_st_fresh,
    csr_st_rate_time,
    sta_st_done,
    sta_st_rd_fresh,
    sta_st_rd_rate_time,
    sta_st_rd_gen
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"
  `include "cvy_hash.vh"

  localparam TBL_OP_NONE = 2'd0;
  localparam KEY_HI_W = KEY_W - 32;
  localparam ACT_HI_W = ACT_W - 96;

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [APB_ADDR_W-1:0] addr;
  input wire [APB_DATA_W-1:0] wdata;
  input wire [APB_DATA_W/8-1:0] strb;
  output reg rd_hit;
  output reg [APB_DATA_W-1:0] rd_data;
  output reg tbl_busy;
  output reg st_busy;
  output reg cmd_valid;
  output reg cmd_done;
  output reg csr_tbl_valid;
  input wire lkp_tbl_ready;
  output reg [TBL_OP_W-1:0] csr_tbl_op;
  output reg [TBL_TGT_W-1:0] csr_tbl_target;
  output reg [TBL_IDX_W-1:0] csr_tbl_index;
  output reg [KEY_W-1:0] csr_tbl_key;
  output reg [KEY_W-1:0] csr_tbl_mask;
  output reg [ACT_W-1:0] csr_tbl_action;
  input wire lkp_tbl_done;
  input wire lkp_tbl_rd_valid;
  input wire [KEY_W-1:0] lkp_tbl_rd_key;
  input wire [KEY_W-1:0] lkp_tbl_rd_mask;
  input wire [ACT_W-1:0] lkp_tbl_rd_action;
  output reg csr_st_valid;
  input wire sta_st_ready;
  output reg [ST_OP_W-1:0] csr_st_op;
  output reg [STATE_IDX_W-1:0] csr_st_index;
  output reg [FRESH_W-1:0] csr_st_fresh;
  output reg [RATE_TIME_W-1:0] csr_st_rate_time;
  input wire sta_st_done;
  input wire [FRESH_W-1:0] sta_st_rd_fresh;
  input wire [RATE_TIME_W-1:0] sta_st_rd_rate_time;
  input wire [GEN_W-1:0] sta_st_rd_gen;

  reg [GEN_W-1:0] st_gen_q;

  reg [31:0] tbl_cmd_word;
  reg [31:0] st_cmd_word;
  wire [31:0] key_hi_word;
  wire [31:0] mask_hi_word;
  wire [31:0] action_hi_word;
  wire [31:0] new_tbl_cmd;
  wire [31:0] new_st_cmd;
  wire unused_reserved;
  wire [TBL_OP_W-1:0] new_tbl_op;
  wire [ST_OP_W-1:0] new_st_op;
  wire tbl_start;
  wire st_start;
  wire tbl_finish;
  wire st_finish;
  wire [ROW_W-1:0] hash0;
  wire [ROW_W-1:0] hash1;

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] lanes;
    reg [31:0] lane_mask;
    begin
      lane_mask = {{8{lanes[3]}}, {8{lanes[2]}}, {8{lanes[1]}}, {8{lanes[0]}}};
      merge = (data & lane_mask) | (old & ~lane_mask);
    end
  endfunction

  // Byte lanes not written keep the register's own value. Each register merges
  // with itself rather than with the read mux, which keeps the mux off the
  // write path.
  always @* begin
    tbl_cmd_word = 32'd0;
    tbl_cmd_word[TBL_CMD_OP_LSB+:TBL_OP_W] = csr_tbl_op;
    tbl_cmd_word[TBL_CMD_TGT_LSB+:TBL_TGT_W] = csr_tbl_target;
    tbl_cmd_word[TBL_CMD_INDEX_LSB+:TBL_IDX_W] = csr_tbl_index;
    st_cmd_word = 32'd0;
    st_cmd_word[ST_CMD_OP_LSB+:ST_OP_W] = csr_st_op;
    st_cmd_word[ST_CMD_INDEX_LSB+:STATE_IDX_W] = csr_st_index;
  end

  assign new_tbl_cmd = merge(tbl_cmd_word, wdata, strb);
  assign key_hi_word = merge({{(32 - KEY_HI_W) {1'b0}}, csr_tbl_key[KEY_W-1:32]}, wdata, strb);
  assign mask_hi_word = merge({{(32 - KEY_HI_W) {1'b0}}, csr_tbl_mask[KEY_W-1:32]}, wdata, strb);
  assign action_hi_word = merge(
      {{(32 - ACT_HI_W) {1'b0}}, csr_tbl_action[ACT_W-1:96]}, wdata, strb
  );
  assign new_st_cmd = merge(st_cmd_word, wdata, strb);
  assign new_tbl_op = new_tbl_cmd[TBL_CMD_OP_LSB+:TBL_OP_W];
  assign new_st_op = new_st_cmd[ST_CMD_OP_LSB+:ST_OP_W];

  // reserved bits of the merged words
  assign unused_reserved = ^{key_hi_word, mask_hi_word, action_hi_word, new_tbl_cmd, new_st_cmd};

  // only a known operation starts a command
  assign tbl_start = wr_en && addr == REG_TBL_CMD && new_tbl_op != TBL_OP_NONE;
  assign st_start = wr_en && addr == REG_ST_CMD && (new_st_op == ST_OP_INIT || new_st_op == ST_OP_READ);
  assign tbl_finish = tbl_busy && lkp_tbl_done;
  assign st_finish = st_busy && sta_st_done;

  assign hash0 = cvy_hash0(csr_tbl_key);
  assign hash1 = cvy_hash1(csr_tbl_key);

  // table command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_op <= {TBL_OP_W{1'b0}};
      csr_tbl_target <= {TBL_TGT_W{1'b0}};
      csr_tbl_index <= {TBL_IDX_W{1'b0}};
      csr_tbl_valid <= 1'b0;
      tbl_busy <= 1'b0;
      cmd_valid <= 1'b0;
    end else begin
      if (wr_en && addr == REG_TBL_CMD) begin
        csr_tbl_op <= new_tbl_op;
        csr_tbl_target <= new_tbl_cmd[TBL_CMD_TGT_LSB+:TBL_TGT_W];
        csr_tbl_index <= new_tbl_cmd[TBL_CMD_INDEX_LSB+:TBL_IDX_W];
      end
      if (tbl_start) begin
        csr_tbl_valid <= 1'b1;
        tbl_busy <= 1'b1;
      end else begin
        if (csr_tbl_valid && lkp_tbl_ready) begin
          csr_tbl_valid <= 1'b0;
        end
        if (tbl_finish) begin
          tbl_busy <= 1'b0;
        end
      end
      if (tbl_finish && csr_tbl_op == TBL_OP_READ) begin
        cmd_valid <= lkp_tbl_rd_valid;
      end
    end
  end

  // table entry, loaded back by a read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_key <= {KEY_W{1'b0}};
      csr_tbl_mask <= {KEY_W{1'b0}};
      csr_tbl_action <= {ACT_W{1'b0}};
    end else if (tbl_finish && csr_tbl_op == TBL_OP_READ) begin
      csr_tbl_key <= lkp_tbl_rd_key;
      csr_tbl_mask <= lkp_tbl_rd_mask;
      csr_tbl_action <= lkp_tbl_rd_action;
    end else if (wr_en) begin
      case (addr)
        REG_TBL_KEY0:  csr_tbl_key[31:0] <= merge(csr_tbl_key[31:0], wdata, strb);
        REG_TBL_KEY1:  csr_tbl_key[KEY_W-1:32] <= key_hi_word[KEY_HI_W-1:0];
        REG_TBL_MASK0: csr_tbl_mask[31:0] <= merge(csr_tbl_mask[31:0], wdata, strb);
        REG_TBL_MASK1: csr_tbl_mask[KEY_W-1:32] <= mask_hi_word[KEY_HI_W-1:0];
        REG_TBL_ACT0:  csr_tbl_action[31:0] <= merge(csr_tbl_action[31:0], wdata, strb);
        REG_TBL_ACT1:  csr_tbl_action[63:32] <= merge(csr_tbl_action[63:32], wdata, strb);
        REG_TBL_ACT2:  csr_tbl_action[95:64] <= merge(csr_tbl_action[95:64], wdata, strb);
        REG_TBL_ACT3:  csr_tbl_action[ACT_W-1:96] <= action_hi_word[ACT_HI_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // state command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_st_op <= {ST_OP_W{1'b0}};
      csr_st_index <= {STATE_IDX_W{1'b0}};
      csr_st_valid <= 1'b0;
      st_busy <= 1'b0;
    end else begin
      if (wr_en && addr == REG_ST_CMD) begin
        csr_st_op <= new_st_op;
        csr_st_index <= new_st_cmd[ST_CMD_INDEX_LSB+:STATE_IDX_W];
      end
      if (st_start) begin
        csr_st_valid <= 1'b1;
        st_busy <= 1'b1;
      end else begin
        if (csr_st_valid && sta_st_ready) begin
          csr_st_valid <= 1'b0;
        end
        if (st_finish) begin
          st_busy <= 1'b0;
        end
      end
    end
  end

  // state data, loaded back by a read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_st_fresh <= {FRESH_W{1'b0}};
      csr_st_rate_time <= {RATE_TIME_W{1'b0}};
      st_gen_q <= {GEN_W{1'b0}};
    end else if (st_finish && csr_st_op == ST_OP_READ) begin
      csr_st_fresh <= sta_st_rd_fresh;
      csr_st_rate_time <= sta_st_rd_rate_time;
      st_gen_q <= sta_st_rd_gen;
    end else if (wr_en) begin
      case (addr)
        REG_ST_FRESH0: csr_st_fresh[31:0] <= merge(csr_st_fresh[31:0], wdata, strb);
        REG_ST_FRESH1: csr_st_fresh[63:32] <= merge(csr_st_fresh[63:32], wdata, strb);
        REG_ST_TIME0:  csr_st_rate_time[31:0] <= merge(csr_st_rate_time[31:0], wdata, strb);
        REG_ST_TIME1:  csr_st_rate_time[63:32] <= merge(csr_st_rate_time[63:32], wdata, strb);
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_done <= 1'b0;
    end else begin
      cmd_done <= tbl_finish | st_finish;
    end
  end

  // read back, reserved bits as zero
  always @* begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (addr)
      REG_TBL_CMD: rd_data = tbl_cmd_word;
      REG_TBL_KEY0: rd_data = csr_tbl_key[31:0];
      REG_TBL_KEY1: rd_data[KEY_HI_W-1:0] = csr_tbl_key[KEY_W-1:32];
      REG_TBL_MASK0: rd_data = csr_tbl_mask[31:0];
      REG_TBL_MASK1: rd_data[KEY_HI_W-1:0] = csr_tbl_mask[KEY_W-1:32];
      REG_TBL_ACT0: rd_data = csr_tbl_action[31:0];
      REG_TBL_ACT1: rd_data = csr_tbl_action[63:32];
      REG_TBL_ACT2: rd_data = csr_tbl_action[95:64];
      REG_TBL_ACT3: rd_data[ACT_HI_W-1:0] = csr_tbl_action[ACT_W-1:96];
      REG_TBL_HASH: begin
        rd_data[TBL_HASH0_LSB+:ROW_W] = hash0;
        rd_data[TBL_HASH1_LSB+:ROW_W] = hash1;
      end
      REG_ST_CMD: rd_data = st_cmd_word;
      REG_ST_FRESH0: rd_data = csr_st_fresh[31:0];
      REG_ST_FRESH1: rd_data = csr_st_fresh[63:32];
      REG_ST_TIME0: rd_data = csr_st_rate_time[31:0];
      REG_ST_TIME1: rd_data = csr_st_rate_time[63:32];
      REG_ST_GEN: rd_data[GEN_W-1:0] = st_gen_q;
      default: rd_hit = 1'b0;
    endcase
  end

endmodule
