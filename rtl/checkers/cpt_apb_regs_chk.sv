module cpt_apb_regs_chk (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp,
    inv_texel,
    reg_param,
    slots_used,
    err_tex_read,
    err_smp_read,
    err_tex_bad,
    err_smp_bad,
    err_fill
);

  `include "cpt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_apb_psel;
  input logic s_apb_penable;
  input logic s_apb_pwrite;
  input logic [CPT_APB_ADDR_W-1:0] s_apb_paddr;
  input logic [CPT_APB_DATA_W-1:0] s_apb_pwdata;
  input logic [3:0] s_apb_pstrb;
  input logic [2:0] s_apb_pprot;
  input logic [CPT_APB_DATA_W-1:0] s_apb_prdata;
  input logic s_apb_pready;
  input logic s_apb_pslverr;
  input logic [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  input logic [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  input logic inv_tex;
  input logic inv_smp;
  input logic inv_texel;
  input logic [CPT_PARAMS_W-1:0] reg_param;
  input logic [CPT_SLOT_COUNT_W-1:0] slots_used;
  input logic err_tex_read;
  input logic err_smp_read;
  input logic err_tex_bad;
  input logic err_smp_bad;
  input logic err_fill;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable && s_apb_pready;
  wire [51:0] apb_payload = {s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb, s_apb_pprot};

  // reference register model
  logic [31:0] model_tex_base;
  logic [31:0] model_smp_base;
  logic [31:0] model_param[4];
  logic [4:0] model_error;
  logic model_refuse;
  logic [31:0] model_read;
  logic [2:0] model_inv;

  wire [4:0] error_events = {err_fill, err_smp_bad, err_tex_bad, err_smp_read, err_tex_read};
  wire param_zero = s_apb_pwdata[9:0] == 0 || s_apb_pwdata[19:10] == 0 || s_apb_pwdata[29:20] == 0;

  always_comb begin
    model_refuse = 1'b0;
    model_read   = 32'd0;
    case (s_apb_paddr)
      12'h000: begin
        model_read   = 32'h4350_5401;
        model_refuse = s_apb_pwrite;
      end
      12'h004: model_read = model_tex_base;
      12'h008: model_read = model_smp_base;
      12'h00C: model_read = 32'd0;
      12'h010: begin
        model_read   = {23'd0, slots_used != 0, slots_used};
        model_refuse = s_apb_pwrite;
      end
      12'h014: model_read = {27'd0, model_error};
      12'h020, 12'h024, 12'h028, 12'h02C: begin
        model_read   = model_param[s_apb_paddr[3:2]];
        model_refuse = s_apb_pwrite && param_zero;
      end
      default: model_refuse = 1'b1;
    endcase
    if (s_apb_pwrite && s_apb_pstrb != 4'hF) begin
      model_refuse = 1'b1;
    end
    if (model_refuse || s_apb_pwrite) begin
      model_read = 32'd0;
    end
  end

  wire model_write = access && s_apb_pwrite && !model_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_tex_base <= '0;
      model_smp_base <= '0;
      model_param[0] <= {1'b1, 1'b0, 10'd294, 10'd297, 10'd248};
      model_param[1] <= {1'b1, 1'b0, 10'd348, 10'd333, 10'd248};
      model_param[2] <= {1'b0, 1'b0, 10'd256, 10'd256, 10'd256};
      model_param[3] <= {1'b0, 1'b0, 10'd256, 10'd256, 10'd256};
      model_error <= '0;
      model_inv <= '0;
    end else begin
      model_inv   <= '0;
      model_error <= model_error | error_events;
      if (model_write) begin
        case (s_apb_paddr)
          12'h004: model_tex_base <= s_apb_pwdata;
          12'h008: model_smp_base <= s_apb_pwdata;
          12'h00C: model_inv <= s_apb_pwdata[2:0];
          12'h014: model_error <= (model_error & ~s_apb_pwdata[4:0]) | error_events;
          12'h020, 12'h024, 12'h028, 12'h02C:
          model_param[s_apb_paddr[3:2]] <= s_apb_pwdata & 32'hBFFF_FFFF;
          default: ;
        endcase
      end
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_apb_pready && !s_apb_pslverr && !inv_tex
      && !inv_smp && !inv_texel);
  a_ready_open :
  assert property ($past(rst_n) |-> s_apb_pready);

  // apb4 protocol
  a_setup_then_access :
  assert property (setup |=> s_apb_psel && s_apb_penable);
  a_access_stable :
  assert property (s_apb_psel && (!s_apb_penable || !s_apb_pready) |=> $stable(apb_payload));
  a_wait_holds :
  assert property (s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable);
  a_enable_ends :
  assert property (access |=> !s_apb_penable);

  // responses against the model
  a_slverr :
  assert property (access |-> s_apb_pslverr == model_refuse);
  a_read_data :
  assert property (access && !s_apb_pwrite |-> s_apb_prdata == $past(model_read));
  a_refused_zero :
  assert property (access && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  // register outputs
  a_tex_base :
  assert property (reg_tex_base == model_tex_base);
  a_smp_base :
  assert property (reg_smp_base == model_smp_base);
  a_param :
  assert property (reg_param == {model_param[3], model_param[2], model_param[1], model_param[0]});
  a_param_factors :
  assert property (reg_param[9:0] != 0 && reg_param[19:10] != 0 && reg_param[29:20] != 0
      && reg_param[41:32] != 0 && reg_param[51:42] != 0 && reg_param[61:52] != 0
      && reg_param[73:64] != 0 && reg_param[83:74] != 0 && reg_param[93:84] != 0
      && reg_param[105:96] != 0 && reg_param[115:106] != 0 && reg_param[125:116] != 0);
  a_invalidate :
  assert property ({inv_texel, inv_smp, inv_tex} == model_inv);

  c_param_refused :
  cover property (access && s_apb_pwrite && s_apb_pslverr && s_apb_paddr == 12'h020);
  c_invalidate_all :
  cover property (inv_tex && inv_smp && inv_texel);
  c_error_set_and_clear :
  cover property (model_write && s_apb_paddr == 12'h014 && (|(error_events & s_apb_pwdata[4:0])));

endmodule

bind cpt_apb_regs cpt_apb_regs_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pprot(s_apb_pprot),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .reg_tex_base(reg_tex_base),
    .reg_smp_base(reg_smp_base),
    .inv_tex(inv_tex),
    .inv_smp(inv_smp),
    .inv_texel(inv_texel),
    .reg_param(reg_param),
    .slots_used(slots_used),
    .err_tex_read(err_tex_read),
    .err_smp_read(err_smp_read),
    .err_tex_bad(err_tex_bad),
    .err_smp_bad(err_smp_bad),
    .err_fill(err_fill)
);
