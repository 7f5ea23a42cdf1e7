module tb_wrappers;

  logic clk;

  logic sp_a_en;
  logic sp_a_we;
  logic [7:0] sp_a_addr;
  logic [255:0] sp_a_wdata;
  logic [255:0] sp_a_rdata;

  logic sp_b_en;
  logic sp_b_we;
  logic [10:0] sp_b_addr;
  logic [162:0] sp_b_wdata;
  logic [162:0] sp_b_rdata;

  logic sp_c_en;
  logic sp_c_we;
  logic [9:0] sp_c_addr;
  logic [63:0] sp_c_wdata;
  logic [63:0] sp_c_rdata;

  logic sp_d_en;
  logic sp_d_we;
  logic [8:0] sp_d_addr;
  logic [33:0] sp_d_wdata;
  logic [33:0] sp_d_rdata;

  logic sp_e_en;
  logic sp_e_we;
  logic [8:0] sp_e_addr;
  logic [29:0] sp_e_wdata;
  logic [29:0] sp_e_rdata;

  logic sp_f_en;
  logic sp_f_we;
  logic [5:0] sp_f_addr;
  logic [69:0] sp_f_wdata;
  logic [69:0] sp_f_rdata;

  logic sp_g_en;
  logic sp_g_we;
  logic [8:0] sp_g_addr;
  logic [27:0] sp_g_wdata;
  logic [27:0] sp_g_rdata;

  logic sp_h_en;
  logic sp_h_we;
  logic [4:0] sp_h_addr;
  logic [40:0] sp_h_wdata;
  logic [40:0] sp_h_rdata;

  logic tp_a_rd_en;
  logic [11:0] tp_a_rd_addr;
  logic [11:0] tp_a_rd_data;
  logic tp_a_wr_en;
  logic [11:0] tp_a_wr_addr;
  logic [11:0] tp_a_wr_data;

  logic tp_b_rd_en;
  logic [5:0] tp_b_rd_addr;
  logic [77:0] tp_b_rd_data;
  logic tp_b_wr_en;
  logic [5:0] tp_b_wr_addr;
  logic [77:0] tp_b_wr_data;

  logic tp_c_rd_en;
  logic [4:0] tp_c_rd_addr;
  logic [137:0] tp_c_rd_data;
  logic tp_c_wr_en;
  logic [4:0] tp_c_wr_addr;
  logic [137:0] tp_c_wr_data;

  logic tp_d_rd_en;
  logic [8:0] tp_d_rd_addr;
  logic [80:0] tp_d_rd_data;
  logic tp_d_wr_en;
  logic [8:0] tp_d_wr_addr;
  logic [80:0] tp_d_wr_data;

  logic tp_e_rd_en;
  logic [5:0] tp_e_rd_addr;
  logic [40:0] tp_e_rd_data;
  logic tp_e_wr_en;
  logic [5:0] tp_e_wr_addr;
  logic [40:0] tp_e_wr_data;

  logic pk_a_rd_en;
  logic [11:0] pk_a_rd_addr;
  logic [11:0] pk_a_rd_data;
  logic pk_a_wr_en;
  logic [11:0] pk_a_wr_addr;
  logic [11:0] pk_a_wr_data;

  logic pk_b_rd_en;
  logic [11:0] pk_b_rd_addr;
  logic [80:0] pk_b_rd_data;
  logic pk_b_wr_en;
  logic [11:0] pk_b_wr_addr;
  logic [80:0] pk_b_wr_data;

  logic pk_c_rd_en;
  logic [11:0] pk_c_rd_addr;
  logic [10:0] pk_c_rd_data;
  logic pk_c_wr_en;
  logic [11:0] pk_c_wr_addr;
  logic [10:0] pk_c_wr_data;

  logic pk_d_rd_en;
  logic [8:0] pk_d_rd_addr;
  logic [19:0] pk_d_rd_data;
  logic pk_d_wr_en;
  logic [8:0] pk_d_wr_addr;
  logic [19:0] pk_d_wr_data;

  logic pk_e_rd_en;
  logic [5:0] pk_e_rd_addr;
  logic [40:0] pk_e_rd_data;
  logic pk_e_wr_en;
  logic [5:0] pk_e_wr_addr;
  logic [40:0] pk_e_wr_data;

  cvy_ram_sp #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_sp_a (
      .clk(clk),
      .en(sp_a_en),
      .we(sp_a_we),
      .addr(sp_a_addr),
      .wdata(sp_a_wdata),
      .rdata(sp_a_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(2048),
      .WIDTH(163)
  ) u_sp_b (
      .clk(clk),
      .en(sp_b_en),
      .we(sp_b_we),
      .addr(sp_b_addr),
      .wdata(sp_b_wdata),
      .rdata(sp_b_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(1000),
      .WIDTH(64)
  ) u_sp_c (
      .clk(clk),
      .en(sp_c_en),
      .we(sp_c_we),
      .addr(sp_c_addr),
      .wdata(sp_c_wdata),
      .rdata(sp_c_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(300),
      .WIDTH(34)
  ) u_sp_d (
      .clk(clk),
      .en(sp_d_en),
      .we(sp_d_we),
      .addr(sp_d_addr),
      .wdata(sp_d_wdata),
      .rdata(sp_d_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(512),
      .WIDTH(30)
  ) u_sp_e (
      .clk(clk),
      .en(sp_e_en),
      .we(sp_e_we),
      .addr(sp_e_addr),
      .wdata(sp_e_wdata),
      .rdata(sp_e_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(64),
      .WIDTH(70)
  ) u_sp_f (
      .clk(clk),
      .en(sp_f_en),
      .we(sp_f_we),
      .addr(sp_f_addr),
      .wdata(sp_f_wdata),
      .rdata(sp_f_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(300),
      .WIDTH(28)
  ) u_sp_g (
      .clk(clk),
      .en(sp_g_en),
      .we(sp_g_we),
      .addr(sp_g_addr),
      .wdata(sp_g_wdata),
      .rdata(sp_g_rdata)
  );

  cvy_ram_sp #(
      .DEPTH(32),
      .WIDTH(41)
  ) u_sp_h (
      .clk(clk),
      .en(sp_h_en),
      .we(sp_h_we),
      .addr(sp_h_addr),
      .wdata(sp_h_wdata),
      .rdata(sp_h_rdata)
  );

  cvy_ram_tp #(
      .DEPTH(4096),
      .WIDTH(12)
  ) u_tp_a (
      .clk(clk),
      .rd_en(tp_a_rd_en),
      .rd_addr(tp_a_rd_addr),
      .rd_data(tp_a_rd_data),
      .wr_en(tp_a_wr_en),
      .wr_addr(tp_a_wr_addr),
      .wr_data(tp_a_wr_data)
  );

  cvy_ram_tp #(
      .DEPTH(64),
      .WIDTH(78)
  ) u_tp_b (
      .clk(clk),
      .rd_en(tp_b_rd_en),
      .rd_addr(tp_b_rd_addr),
      .rd_data(tp_b_rd_data),
      .wr_en(tp_b_wr_en),
      .wr_addr(tp_b_wr_addr),
      .wr_data(tp_b_wr_data)
  );

  cvy_ram_tp #(
      .DEPTH(32),
      .WIDTH(138)
  ) u_tp_c (
      .clk(clk),
      .rd_en(tp_c_rd_en),
      .rd_addr(tp_c_rd_addr),
      .rd_data(tp_c_rd_data),
      .wr_en(tp_c_wr_en),
      .wr_addr(tp_c_wr_addr),
      .wr_data(tp_c_wr_data)
  );

  cvy_ram_tp #(
      .DEPTH(300),
      .WIDTH(81)
  ) u_tp_d (
      .clk(clk),
      .rd_en(tp_d_rd_en),
      .rd_addr(tp_d_rd_addr),
      .rd_data(tp_d_rd_data),
      .wr_en(tp_d_wr_en),
      .wr_addr(tp_d_wr_addr),
      .wr_data(tp_d_wr_data)
  );

  cvy_ram_tp #(
      .DEPTH(64),
      .WIDTH(41)
  ) u_tp_e (
      .clk(clk),
      .rd_en(tp_e_rd_en),
      .rd_addr(tp_e_rd_addr),
      .rd_data(tp_e_rd_data),
      .wr_en(tp_e_wr_en),
      .wr_addr(tp_e_wr_addr),
      .wr_data(tp_e_wr_data)
  );

  cvy_ram_tp_packed #(
      .DEPTH(4096),
      .WIDTH(12),
      .LANES(16)
  ) u_pk_a (
      .clk(clk),
      .rd_en(pk_a_rd_en),
      .rd_addr(pk_a_rd_addr),
      .rd_data(pk_a_rd_data),
      .wr_en(pk_a_wr_en),
      .wr_addr(pk_a_wr_addr),
      .wr_data(pk_a_wr_data)
  );

  cvy_ram_tp_packed #(
      .DEPTH(4096),
      .WIDTH(81),
      .LANES(16)
  ) u_pk_b (
      .clk(clk),
      .rd_en(pk_b_rd_en),
      .rd_addr(pk_b_rd_addr),
      .rd_data(pk_b_rd_data),
      .wr_en(pk_b_wr_en),
      .wr_addr(pk_b_wr_addr),
      .wr_data(pk_b_wr_data)
  );

  cvy_ram_tp_packed #(
      .DEPTH(4096),
      .WIDTH(11),
      .LANES(16)
  ) u_pk_c (
      .clk(clk),
      .rd_en(pk_c_rd_en),
      .rd_addr(pk_c_rd_addr),
      .rd_data(pk_c_rd_data),
      .wr_en(pk_c_wr_en),
      .wr_addr(pk_c_wr_addr),
      .wr_data(pk_c_wr_data)
  );

  cvy_ram_tp_packed #(
      .DEPTH(300),
      .WIDTH(20),
      .LANES(8)
  ) u_pk_d (
      .clk(clk),
      .rd_en(pk_d_rd_en),
      .rd_addr(pk_d_rd_addr),
      .rd_data(pk_d_rd_data),
      .wr_en(pk_d_wr_en),
      .wr_addr(pk_d_wr_addr),
      .wr_data(pk_d_wr_data)
  );

  cvy_ram_tp_packed #(
      .DEPTH(64),
      .WIDTH(41),
      .LANES(2)
  ) u_pk_e (
      .clk(clk),
      .rd_en(pk_e_rd_en),
      .rd_addr(pk_e_rd_addr),
      .rd_data(pk_e_rd_data),
      .wr_en(pk_e_wr_en),
      .wr_addr(pk_e_wr_addr),
      .wr_data(pk_e_wr_data)
  );

endmodule
