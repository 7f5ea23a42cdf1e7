module cvy_csr_sec (
    clk,
    rst_n,
    wr_en,
    addr,
    wdata,
    strb,
    rd_hit,
    rd_data,
    key_busy,
    key_done,
    cfg_sec_mac_len,
    cfg_sec_fresh_len,
    cfg_sec_fresh_bits,
    cfg_sec_window,
    csr_key_valid,
    mac_key_ready,
    csr_key_index,
    csr_key_value,
    mac_key_done
);

  `include "cvy_defs.vh"
  `include "cvy_regs.vh"

  localparam KEY_WORDS = KEY_VALUE_W / 32;
  localparam PROF_SHIFT = $clog2(REG_SEC_STRIDE);
  localparam [APB_ADDR_W-1:0] SEC_END = REG_SEC_BASE + NUM_PROF * REG_SEC_STRIDE;
  localparam [APB_ADDR_W-1:0] SEC_OFFSET_MASK = REG_SEC_STRIDE - 1;
  localparam [MAC_LEN_W-1:0] MAC_LEN_LOW = MAC_LEN_MIN;
  localparam [MAC_LEN_W-1:0] MAC_LEN_HIGH = MAC_LEN_MAX;
  localparam [FRESH_LEN_W-1:0] FRESH_LEN_HIGH = FRESH_LEN_MAX;

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [APB_ADDR_W-1:0] addr;
  input wire [APB_DATA_W-1:0] wdata;
  input wire [APB_DATA_W/8-1:0] strb;
  output reg rd_hit;
  output reg [APB_DATA_W-1:0] rd_data;
  output reg key_busy;
  output reg key_done;
  output reg [NUM_PROF*MAC_LEN_W-1:0] cfg_sec_mac_len;
  output reg [NUM_PROF*FRESH_LEN_W-1:0] cfg_sec_fresh_len;
  output reg [NUM_PROF*FRESH_BITS_W-1:0] cfg_sec_fresh_bits;
  output wire [NUM_PROF*WINDOW_W-1:0] cfg_sec_window;
  output reg csr_key_valid;
  input wire mac_key_ready;
  output reg [KEY_IDX_W-1:0] csr_key_index;
  output reg [KEY_VALUE_W-1:0] csr_key_value;
  input wire mac_key_done;

  // profile registers as written
  reg [NUM_PROF*MAC_LEN_W-1:0] mac_len_q;
  reg [NUM_PROF*FRESH_LEN_W-1:0] fresh_len_q;
  reg [NUM_PROF*FRESH_BITS_W-1:0] fresh_bits_q;
  reg [NUM_PROF*WINDOW_W-1:0] window_q;
  reg [KEY_VALUE_W-1:0] key_value_q;

  wire sec_block;
  wire [PROF_W-1:0] profile;
  wire [APB_ADDR_W-1:0] sec_offset;
  wire [31:0] new_word;
  wire key_start;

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

  assign sec_block = addr >= REG_SEC_BASE && addr < SEC_END;
  assign profile = addr[PROF_SHIFT+:PROF_W];
  assign sec_offset = addr & SEC_OFFSET_MASK;

  assign new_word = merge(rd_data, wdata, strb);

  // security profiles
  genvar profile_index;
  generate
    for (
        profile_index = 0; profile_index < NUM_PROF; profile_index = profile_index + 1
    ) begin : g_prof
      wire profile_wr;
      wire [MAC_LEN_W-1:0] mac_len;
      wire [FRESH_LEN_W-1:0] fresh_len;
      wire [FRESH_BITS_W-1:0] fresh_bits;
      wire [FRESH_LEN_W-1:0] fresh_len_used;
      wire [FRESH_BITS_W-1:0] fresh_bits_max;

      assign profile_wr = wr_en && sec_block && profile == profile_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mac_len_q[profile_index*MAC_LEN_W+:MAC_LEN_W] <= {MAC_LEN_W{1'b0}};
          fresh_len_q[profile_index*FRESH_LEN_W+:FRESH_LEN_W] <= {FRESH_LEN_W{1'b0}};
          fresh_bits_q[profile_index*FRESH_BITS_W+:FRESH_BITS_W] <= {FRESH_BITS_W{1'b0}};
          window_q[profile_index*WINDOW_W+:WINDOW_W] <= {WINDOW_W{1'b0}};
        end else if (profile_wr) begin
          case (sec_offset)
            REG_SEC_CFG: begin
              mac_len_q[profile_index*MAC_LEN_W+:MAC_LEN_W] <=
                  new_word[SEC_CFG_MAC_LEN_LSB+:MAC_LEN_W];
              fresh_len_q[profile_index*FRESH_LEN_W+:FRESH_LEN_W] <=
                  new_word[SEC_CFG_FRESH_LEN_LSB+:FRESH_LEN_W];
              fresh_bits_q[profile_index*FRESH_BITS_W+:FRESH_BITS_W] <=
                  new_word[SEC_CFG_FRESH_BITS_LSB+:FRESH_BITS_W];
            end
            REG_SEC_WINDOW: window_q[profile_index*WINDOW_W+:WINDOW_W] <= new_word;
            default: begin
            end
          endcase
        end
      end

      // limits applied one cycle after the write, off the register write path
      assign mac_len = mac_len_q[profile_index*MAC_LEN_W+:MAC_LEN_W];
      assign fresh_len = fresh_len_q[profile_index*FRESH_LEN_W+:FRESH_LEN_W];
      assign fresh_bits = fresh_bits_q[profile_index*FRESH_BITS_W+:FRESH_BITS_W];
      assign fresh_len_used = fresh_len > FRESH_LEN_HIGH ? FRESH_LEN_HIGH : fresh_len;
      assign fresh_bits_max = {fresh_len_used, 3'b000};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_sec_mac_len[profile_index*MAC_LEN_W+:MAC_LEN_W] <= MAC_LEN_LOW;
          cfg_sec_fresh_len[profile_index*FRESH_LEN_W+:FRESH_LEN_W] <= {FRESH_LEN_W{1'b0}};
          cfg_sec_fresh_bits[profile_index*FRESH_BITS_W+:FRESH_BITS_W] <= {FRESH_BITS_W{1'b0}};
        end else begin
          cfg_sec_mac_len[profile_index*MAC_LEN_W+:MAC_LEN_W] <= mac_len < MAC_LEN_LOW ?
              MAC_LEN_LOW : (mac_len > MAC_LEN_HIGH ? MAC_LEN_HIGH : mac_len);
          cfg_sec_fresh_len[profile_index*FRESH_LEN_W+:FRESH_LEN_W] <= fresh_len_used;
          cfg_sec_fresh_bits[profile_index*FRESH_BITS_W+:FRESH_BITS_W] <=
              fresh_bits > fresh_bits_max ? fresh_bits_max : fresh_bits;
        end
      end
    end
  endgenerate

  assign cfg_sec_window = window_q;

  // key value words, write only
  genvar word_index;
  generate
    for (word_index = 0; word_index < KEY_WORDS; word_index = word_index + 1) begin : g_key_word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          key_value_q[word_index*32+:32] <= 32'd0;
        end else if (wr_en && addr == REG_KEY_VALUE0 + 4 * word_index) begin
          key_value_q[word_index*32+:32] <= merge(key_value_q[word_index*32+:32], wdata, strb);
        end
      end
    end
  endgenerate

  // key load; the caller refuses a write while busy or before init
  assign key_start = wr_en && addr == REG_KEY_CMD;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_key_valid <= 1'b0;
      csr_key_index <= {KEY_IDX_W{1'b0}};
      key_busy <= 1'b0;
      key_done <= 1'b0;
    end else begin
      if (key_start) begin
        csr_key_valid <= 1'b1;
        csr_key_index <= new_word[KEY_CMD_INDEX_LSB+:KEY_IDX_W];
        key_busy <= 1'b1;
      end else begin
        if (csr_key_valid && mac_key_ready) begin
          csr_key_valid <= 1'b0;
        end
        if (key_busy && mac_key_done) begin
          key_busy <= 1'b0;
        end
      end
      key_done <= key_busy && mac_key_done;
    end
  end

  // the key is copied at the command, so KEY_VALUE can be rewritten while it waits
  always @(posedge clk) begin
    if (key_start) begin
      csr_key_value <= key_value_q;
    end
  end

  // read back, reserved bits and write-only registers as zero
  always @* begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    if (sec_block) begin
      case (sec_offset)
        REG_SEC_CFG: begin
          rd_data[SEC_CFG_MAC_LEN_LSB+:MAC_LEN_W] = mac_len_q[profile*MAC_LEN_W+:MAC_LEN_W];
          rd_data[SEC_CFG_FRESH_LEN_LSB+:FRESH_LEN_W] = fresh_len_q[profile*FRESH_LEN_W+:FRESH_LEN_W];
          rd_data[SEC_CFG_FRESH_BITS_LSB+:FRESH_BITS_W] =
              fresh_bits_q[profile*FRESH_BITS_W+:FRESH_BITS_W];
        end
        REG_SEC_WINDOW: rd_data = window_q[profile*WINDOW_W+:WINDOW_W];
        default: rd_hit = 1'b0;
      endcase
    end else begin
      case (addr)
        REG_KEY_VALUE0, REG_KEY_VALUE1, REG_KEY_VALUE2, REG_KEY_VALUE3, REG_KEY_CMD: begin
        end
        default: rd_hit = 1'b0;
      endcase
    end
  end

endmodule
