// Contents and read data start unknown, as after power-up.

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] contents[256];

  // a write leaves rd_out unchanged
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      contents[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= contents[addr_in];
    end
  end

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] contents[256];

  // a write leaves rd_out unchanged
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      contents[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= contents[addr_in];
    end
  end

endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  logic [33:0] contents[256];

  // a write leaves rd_out unchanged
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      contents[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= contents[addr_in];
    end
  end

endmodule
