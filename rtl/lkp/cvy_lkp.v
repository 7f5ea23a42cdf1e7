module cvy_lkp (
    clk,
    rst_n,
    lkp_init_done,
    sta_lk_valid,
    lkp_lk_ready,
    sta_lk_key,
    sta_lk_tag,
    lkp_rsp_valid,
    lkp_rsp_tag,
    lkp_rsp_hit,
    lkp_rsp_action,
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
    lkp_tbl_rd_action
);

  `include "cvy_defs.vh"

  localparam NUM_SLOT = 4;

  // command sequencer states
  localparam SEQ_W = 3;
  localparam SEQ_INIT = 3'd0;
  localparam SEQ_IDLE = 3'd1;
  localparam SEQ_EXEC = 3'd2;
  localparam SEQ_RAM = 3'd3;
  localparam SEQ_RAM_READ = 3'd4;
  localparam SEQ_TERN_WAIT = 3'd5;

  // A ternary write lands value, mask and valid first and the action three
  // cycles later, the distance from the compare (s1) to the action select
  // (s4), so a key in flight sees the whole old or the whole new entry.
  localparam TERN_ACTION_DELAY = 2'd2;

  localparam [ROW_W-1:0] SWEEP_LAST = {ROW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  output reg lkp_init_done;
  input wire sta_lk_valid;
  output reg lkp_lk_ready;
  input wire [KEY_W-1:0] sta_lk_key;
  input wire [TAG_W-1:0] sta_lk_tag;
  output reg lkp_rsp_valid;
  output reg [TAG_W-1:0] lkp_rsp_tag;
  output reg [HIT_W-1:0] lkp_rsp_hit;
  output reg [ACT_W-1:0] lkp_rsp_action;
  input wire csr_tbl_valid;
  output wire lkp_tbl_ready;
  input wire [TBL_OP_W-1:0] csr_tbl_op;
  input wire [TBL_TGT_W-1:0] csr_tbl_target;
  input wire [TBL_IDX_W-1:0] csr_tbl_index;
  input wire [KEY_W-1:0] csr_tbl_key;
  input wire [KEY_W-1:0] csr_tbl_mask;
  input wire [ACT_W-1:0] csr_tbl_action;
  output reg lkp_tbl_done;
  output reg lkp_tbl_rd_valid;
  output reg [KEY_W-1:0] lkp_tbl_rd_key;
  output reg [KEY_W-1:0] lkp_tbl_rd_mask;
  output reg [ACT_W-1:0] lkp_tbl_rd_action;

  // key pipeline
  wire key_accept;
  reg key_valid_s1;
  reg key_valid_s2;
  reg key_valid_s3;
  reg key_valid_s4;
  reg key_valid_s5;
  reg [KEY_W-1:0] key_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [TAG_W-1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [TAG_W-1:0] tag_s4;
  reg [TAG_W-1:0] tag_s5;

  // command sequencer
  reg [SEQ_W-1:0] state_q;
  reg [SEQ_W-1:0] state_next;
  reg [ROW_W-1:0] sweep_q;
  reg [1:0] wait_q;
  reg [TBL_OP_W-1:0] cmd_op_q;
  reg [TBL_TGT_W-1:0] cmd_target_q;
  reg [TBL_IDX_W-1:0] cmd_index_q;
  reg [KEY_W-1:0] cmd_key_q;
  reg [KEY_W-1:0] cmd_mask_q;
  reg [ACT_W-1:0] cmd_action_q;
  wire cmd_accept;
  wire accept_exact;
  wire tn_index_ok;
  wire cmd_is_write;
  wire cmd_is_read;
  wire cmd_is_invalidate;
  wire cmd_changes;
  wire init_active;
  wire sweep_last;
  reg cmd_finish;
  reg rd_capture;
  reg rd_valid_next;
  reg [KEY_W-1:0] rd_key_next;
  reg [KEY_W-1:0] rd_mask_next;
  reg [ACT_W-1:0] rd_action_next;

  // exact ways
  reg [NUM_SLOT-1:0] ram_cmd_en;
  wire ram_cmd_we;
  wire [ROW_W-1:0] ram_cmd_row;
  wire [ENTRY_W-1:0] ram_cmd_wdata;
  wire [ENTRY_W-1:0] ram_rd_entry;
  wire ex_hit_s5;
  wire [ACT_W-1:0] ex_action_s5;

  // ternary table
  wire tn_fields_en;
  wire tn_action_en;
  wire [TERN_IDX_W-1:0] tn_wr_index;
  wire tn_wr_valid;
  wire [KEY_W-1:0] tn_wr_value;
  wire [KEY_W-1:0] tn_wr_mask;
  wire [ACT_W-1:0] tn_wr_action;
  wire tn_rd_valid;
  wire [KEY_W-1:0] tn_rd_value;
  wire [KEY_W-1:0] tn_rd_mask;
  wire [ACT_W-1:0] tn_rd_action;
  wire tn_hit_s5;
  wire [ACT_W-1:0] tn_action_s5;

  // defaults
  wire df_wr_en;
  wire [DEFAULT_IDX_W-1:0] df_wr_index;
  wire df_wr_valid;
  wire [ACT_W-1:0] df_wr_action;
  wire df_rd_valid;
  wire [ACT_W-1:0] df_rd_action;
  wire df_index_ok;
  wire df_valid_s5;
  wire [ACT_W-1:0] df_action_s5;

  assign key_accept = sta_lk_valid & lkp_lk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_s1 <= 1'b0;
      key_valid_s2 <= 1'b0;
      key_valid_s3 <= 1'b0;
      key_valid_s4 <= 1'b0;
      key_valid_s5 <= 1'b0;
    end else begin
      key_valid_s1 <= key_accept;
      key_valid_s2 <= key_valid_s1;
      key_valid_s3 <= key_valid_s2;
      key_valid_s4 <= key_valid_s3;
      key_valid_s5 <= key_valid_s4;
    end
  end

  always @(posedge clk) begin
    key_s1 <= sta_lk_key;
    tag_s1 <= sta_lk_tag;
    tag_s2 <= tag_s1;
    tag_s3 <= tag_s2;
    tag_s4 <= tag_s3;
    tag_s5 <= tag_s4;
  end

  // command decode
  assign lkp_tbl_ready = state_q == SEQ_IDLE;
  assign cmd_accept = csr_tbl_valid & lkp_tbl_ready;
  assign accept_exact = cmd_accept && csr_tbl_target == TBL_TGT_EXACT &&
      (csr_tbl_op == TBL_OP_WRITE || csr_tbl_op == TBL_OP_READ || csr_tbl_op == TBL_OP_INVALIDATE);
  assign cmd_is_write = cmd_op_q == TBL_OP_WRITE;
  assign cmd_is_read = cmd_op_q == TBL_OP_READ;
  assign cmd_is_invalidate = cmd_op_q == TBL_OP_INVALIDATE;
  assign cmd_changes = cmd_is_write | cmd_is_invalidate;
  assign init_active = state_q == SEQ_INIT;
  assign sweep_last = sweep_q == SWEEP_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_q <= {TBL_OP_W{1'b0}};
      cmd_target_q <= {TBL_TGT_W{1'b0}};
      cmd_index_q <= {TBL_IDX_W{1'b0}};
    end else if (cmd_accept) begin
      cmd_op_q <= csr_tbl_op;
      cmd_target_q <= csr_tbl_target;
      cmd_index_q <= csr_tbl_index;
    end
  end

  always @(posedge clk) begin
    if (cmd_accept) begin
      cmd_key_q <= csr_tbl_key;
      cmd_mask_q <= csr_tbl_mask;
      cmd_action_q <= csr_tbl_action;
    end
  end

  // sequencer
  always @* begin
    state_next = state_q;
    cmd_finish = 1'b0;
    rd_capture = 1'b0;
    case (state_q)
      SEQ_INIT: begin
        if (sweep_last) begin
          state_next = SEQ_IDLE;
        end
      end
      SEQ_IDLE: begin
        if (cmd_accept) begin
          state_next = SEQ_EXEC;
        end
      end
      SEQ_EXEC: begin
        if (cmd_target_q == TBL_TGT_EXACT && (cmd_changes || cmd_is_read)) begin
          state_next = SEQ_RAM;
        end else if (cmd_target_q == TBL_TGT_TERN && cmd_changes && tn_index_ok) begin
          state_next = SEQ_TERN_WAIT;
        end else begin
          state_next = SEQ_IDLE;
          cmd_finish = 1'b1;
          rd_capture = cmd_is_read;
        end
      end
      SEQ_RAM: begin
        if (cmd_is_read) begin
          state_next = SEQ_RAM_READ;
        end else begin
          state_next = SEQ_IDLE;
          cmd_finish = 1'b1;
        end
      end
      SEQ_RAM_READ: begin
        state_next = SEQ_IDLE;
        cmd_finish = 1'b1;
        rd_capture = 1'b1;
      end
      SEQ_TERN_WAIT: begin
        if (wait_q == 2'd0) begin
          state_next = SEQ_IDLE;
          cmd_finish = 1'b1;
        end
      end
      default: begin
        state_next = SEQ_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_INIT;
      sweep_q <= {ROW_W{1'b0}};
      wait_q <= 2'd0;
      lkp_init_done <= 1'b0;
      lkp_lk_ready <= 1'b0;
      lkp_tbl_done <= 1'b0;
    end else begin
      state_q <= state_next;
      if (init_active) begin
        sweep_q <= sweep_q + 1'b1;
      end
      if (state_q == SEQ_EXEC) begin
        wait_q <= TERN_ACTION_DELAY;
      end else if (wait_q != 2'd0) begin
        wait_q <= wait_q - 1'b1;
      end
      if (init_active && sweep_last) begin
        lkp_init_done <= 1'b1;
      end
      // keys pause for one cycle so the way RAMs are free in SEQ_RAM
      lkp_lk_ready <= state_next != SEQ_INIT && !accept_exact;
      lkp_tbl_done <= cmd_finish;
    end
  end

  // exact ways: sweep clears, then one command access per exact command
  always @* begin
    ram_cmd_en = {NUM_SLOT{1'b0}};
    if (init_active) begin
      ram_cmd_en = {NUM_SLOT{1'b1}};
    end else if (state_q == SEQ_RAM) begin
      ram_cmd_en[cmd_index_q[TBL_IDX_W-1:ROW_W]] = 1'b1;
    end
  end

  assign ram_cmd_we = init_active | cmd_changes;
  assign ram_cmd_row = init_active ? sweep_q : cmd_index_q[ROW_W-1:0];
  assign ram_cmd_wdata = (!init_active && cmd_is_write) ?
      {cmd_action_q, cmd_key_q, 1'b1} : {ENTRY_W{1'b0}};

  // ternary
  assign tn_fields_en = (init_active && sweep_q < TERN_ENTRIES) ||
      (state_q == SEQ_EXEC && cmd_target_q == TBL_TGT_TERN && cmd_changes && tn_index_ok);
  assign tn_action_en = (init_active && sweep_q < TERN_ENTRIES) ||
      (state_q == SEQ_TERN_WAIT && wait_q == 2'd0);
  assign tn_wr_index = init_active ? sweep_q[TERN_IDX_W-1:0] : cmd_index_q[TERN_IDX_W-1:0];
  assign tn_wr_valid = !init_active && cmd_is_write;
  assign tn_wr_value = tn_wr_valid ? cmd_key_q : {KEY_W{1'b0}};
  assign tn_wr_mask = tn_wr_valid ? cmd_mask_q : {KEY_W{1'b0}};
  assign tn_wr_action = tn_wr_valid ? cmd_action_q : {ACT_W{1'b0}};

  assign tn_index_ok = cmd_index_q < TERN_ENTRIES;

  // defaults
  assign df_index_ok = cmd_index_q < NUM_DEFAULT;
  assign df_wr_en = (init_active && sweep_q < NUM_DEFAULT) ||
      (state_q == SEQ_EXEC && cmd_target_q == TBL_TGT_DEFAULT && cmd_changes && df_index_ok);
  assign df_wr_index = init_active ? sweep_q[DEFAULT_IDX_W-1:0] : cmd_index_q[DEFAULT_IDX_W-1:0];
  assign df_wr_valid = !init_active && cmd_is_write;
  assign df_wr_action = df_wr_valid ? cmd_action_q : {ACT_W{1'b0}};

  // read data
  always @* begin
    rd_valid_next = 1'b0;
    rd_key_next = {KEY_W{1'b0}};
    rd_mask_next = {KEY_W{1'b0}};
    rd_action_next = {ACT_W{1'b0}};
    case (cmd_target_q)
      TBL_TGT_EXACT: begin
        rd_valid_next = ram_rd_entry[ENTRY_VALID_BIT];
        rd_key_next = ram_rd_entry[ENTRY_KEY_LSB+:KEY_W];
        rd_action_next = ram_rd_entry[ENTRY_ACT_LSB+:ACT_W];
      end
      TBL_TGT_TERN: begin
        if (tn_index_ok) begin
          rd_valid_next = tn_rd_valid;
          rd_key_next = tn_rd_value;
          rd_mask_next = tn_rd_mask;
          rd_action_next = tn_rd_action;
        end
      end
      TBL_TGT_DEFAULT: begin
        if (df_index_ok) begin
          rd_valid_next  = df_rd_valid;
          rd_action_next = df_rd_action;
        end
      end
      default: begin
        rd_valid_next = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_tbl_rd_valid <= 1'b0;
      lkp_tbl_rd_key <= {KEY_W{1'b0}};
      lkp_tbl_rd_mask <= {KEY_W{1'b0}};
      lkp_tbl_rd_action <= {ACT_W{1'b0}};
    end else if (rd_capture) begin
      lkp_tbl_rd_valid <= rd_valid_next;
      lkp_tbl_rd_key <= rd_key_next;
      lkp_tbl_rd_mask <= rd_mask_next;
      lkp_tbl_rd_action <= rd_action_next;
    end
  end

  cvy_lkp_exact u_exact (
      .clk(clk),
      .rst_n(rst_n),
      .key_valid_s1(key_valid_s1),
      .key_s1(key_s1),
      .ram_cmd_en(ram_cmd_en),
      .ram_cmd_we(ram_cmd_we),
      .ram_cmd_row(ram_cmd_row),
      .ram_cmd_wdata(ram_cmd_wdata),
      .ram_rd_sel(cmd_index_q[TBL_IDX_W-1:ROW_W]),
      .ram_rd_entry(ram_rd_entry),
      .ex_hit_s5(ex_hit_s5),
      .ex_action_s5(ex_action_s5)
  );

  cvy_lkp_tern u_tern (
      .clk(clk),
      .rst_n(rst_n),
      .key_s1(key_s1),
      .wr_fields_en(tn_fields_en),
      .wr_action_en(tn_action_en),
      .wr_index(tn_wr_index),
      .wr_valid(tn_wr_valid),
      .wr_value(tn_wr_value),
      .wr_mask(tn_wr_mask),
      .wr_action(tn_wr_action),
      .rd_index(cmd_index_q[TERN_IDX_W-1:0]),
      .rd_valid(tn_rd_valid),
      .rd_value(tn_rd_value),
      .rd_mask(tn_rd_mask),
      .rd_action(tn_rd_action),
      .tn_hit_s5(tn_hit_s5),
      .tn_action_s5(tn_action_s5)
  );

  cvy_lkp_dflt u_dflt (
      .clk(clk),
      .rst_n(rst_n),
      .source_s1(key_s1[KEY_SRC_LSB+:PORT_W]),
      .type_s1(key_s1[KEY_TYPE_LSB+:KEY_TYPE_W]),
      .wr_en(df_wr_en),
      .wr_index(df_wr_index),
      .wr_valid(df_wr_valid),
      .wr_action(df_wr_action),
      .rd_index(cmd_index_q[DEFAULT_IDX_W-1:0]),
      .rd_valid(df_rd_valid),
      .rd_action(df_rd_action),
      .df_valid_s5(df_valid_s5),
      .df_action_s5(df_action_s5)
  );

  // priority merge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_rsp_valid <= 1'b0;
    end else begin
      lkp_rsp_valid <= key_valid_s5;
    end
  end

  always @(posedge clk) begin
    lkp_rsp_tag <= tag_s5;
    if (ex_hit_s5) begin
      lkp_rsp_hit <= HIT_EXACT;
      lkp_rsp_action <= ex_action_s5;
    end else if (tn_hit_s5) begin
      lkp_rsp_hit <= HIT_TERN;
      lkp_rsp_action <= tn_action_s5;
    end else if (df_valid_s5) begin
      lkp_rsp_hit <= HIT_DEFAULT;
      lkp_rsp_action <= df_action_s5;
    end else begin
      lkp_rsp_hit <= HIT_NONE;
      lkp_rsp_action <= {ACT_W{1'b0}};
    end
  end

endmodule
