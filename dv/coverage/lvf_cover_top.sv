// Top-level cover points

module lvf_cover_top (
    input logic clk,
    input logic rst_n,

    // Redirect into a full queue
    input logic be_redirect,
    input logic queue_full,
    input logic dlv_ready,

    // Traffic in flight
    input logic fills_busy,
    input logic walks_busy,
    input logic prefetch_busy,
    input logic queue_busy,
    input logic ibuf_busy,

    // Delivery
    input logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_valid,
    input logic [lvf_pkg::DELIVER_LANES-1:0][31:0] dlv_raw,
    input logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_rvc,
    input logic [lvf_pkg::DELIVER_LANES-1:0][ 1:0] dlv_fusion,
    input logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_rvc2,
    input logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_exc_valid
);

  default clocking @(posedge clk);
  endclocking

  // Redirect into a full FTQ while the back end takes no ops. The FTQ is full
  // at 63 entries, because the last one is the reserve entry.
  full_queue_stalled_redirect :
  cover property (rst_n && be_redirect && queue_full && !dlv_ready);

  // Reset entered with each kind of traffic in flight. The state is sampled
  // at the first edge with rst_n low, before the reset clears it.
  logic was_running;

  always_ff @(posedge clk) was_running <= rst_n;

  reset_with_fills :
  cover property (was_running && !rst_n && fills_busy);
  reset_with_walks :
  cover property (was_running && !rst_n && walks_busy);
  reset_with_prefetch :
  cover property (was_running && !rst_n && prefetch_busy);
  reset_with_queue :
  cover property (was_running && !rst_n && queue_busy);
  reset_with_ibuf :
  cover property (was_running && !rst_n && ibuf_busy);

  // Compressed forms of RV64GC
  typedef enum logic [5:0] {
    RVC_NONE,
    RVC_ADDI4SPN,
    RVC_FLD,
    RVC_LW,
    RVC_LD,
    RVC_FSD,
    RVC_SW,
    RVC_SD,
    RVC_ADDI,
    RVC_ADDIW,
    RVC_LI,
    RVC_ADDI16SP,
    RVC_LUI,
    RVC_SRLI,
    RVC_SRAI,
    RVC_ANDI,
    RVC_SUB,
    RVC_XOR,
    RVC_OR,
    RVC_AND,
    RVC_SUBW,
    RVC_ADDW,
    RVC_J,
    RVC_BEQZ,
    RVC_BNEZ,
    RVC_SLLI,
    RVC_FLDSP,
    RVC_LWSP,
    RVC_LDSP,
    RVC_JR,
    RVC_MV,
    RVC_EBREAK,
    RVC_JALR,
    RVC_ADD,
    RVC_FSDSP,
    RVC_SWSP,
    RVC_SDSP,
    RVC_FORMS
  } rvc_form_t;

  // Decode a parcel into its form. Reserved encodings give RVC_NONE. A HINT
  // counts as the form it is encoded in (c.li x0 as c.li), because it
  // expands as that instruction.
  function automatic rvc_form_t rvc_form(logic [15:0] parcel);
    logic [4:0] rd;
    logic [4:0] rs2;
    logic [5:0] imm;
    logic [2:0] arith;
    rd = parcel[11:7];
    rs2 = parcel[6:2];
    imm = {parcel[12], parcel[6:2]};
    arith = {parcel[12], parcel[6:5]};
    case (parcel[1:0])
      2'b00:
      case (parcel[15:13])
        3'b000:  return parcel[12:5] != '0 ? RVC_ADDI4SPN : RVC_NONE;
        3'b001:  return RVC_FLD;
        3'b010:  return RVC_LW;
        3'b011:  return RVC_LD;
        3'b101:  return RVC_FSD;
        3'b110:  return RVC_SW;
        3'b111:  return RVC_SD;
        default: return RVC_NONE;
      endcase
      2'b01:
      case (parcel[15:13])
        3'b000: return RVC_ADDI;
        3'b001: return rd != '0 ? RVC_ADDIW : RVC_NONE;
        3'b010: return RVC_LI;
        3'b011: begin
          if (imm == '0) return RVC_NONE;
          return rd == 5'd2 ? RVC_ADDI16SP : RVC_LUI;
        end
        3'b100:
        case (parcel[11:10])
          2'b00: return RVC_SRLI;
          2'b01: return RVC_SRAI;
          2'b10: return RVC_ANDI;
          default:
          case (arith)
            3'b000:  return RVC_SUB;
            3'b001:  return RVC_XOR;
            3'b010:  return RVC_OR;
            3'b011:  return RVC_AND;
            3'b100:  return RVC_SUBW;
            3'b101:  return RVC_ADDW;
            default: return RVC_NONE;
          endcase
        endcase
        3'b101: return RVC_J;
        3'b110: return RVC_BEQZ;
        default: return RVC_BNEZ;
      endcase
      2'b10:
      case (parcel[15:13])
        3'b000:  return RVC_SLLI;
        3'b001:  return RVC_FLDSP;
        3'b010:  return rd != '0 ? RVC_LWSP : RVC_NONE;
        3'b011:  return rd != '0 ? RVC_LDSP : RVC_NONE;
        3'b100: begin
          if (rs2 != '0) return parcel[12] ? RVC_ADD : RVC_MV;
          if (!parcel[12]) return rd != '0 ? RVC_JR : RVC_NONE;
          return rd == '0 ? RVC_EBREAK : RVC_JALR;
        end
        3'b101:  return RVC_FSDSP;
        3'b110:  return RVC_SWSP;
        default: return RVC_SDSP;
      endcase
      default: return RVC_NONE;
    endcase
  endfunction

  // Forms and fused halves among the ops taken this cycle
  logic      [RVC_FORMS-1:1] taken_forms;
  logic                      fused_first_rvc;
  logic                      fused_second_rvc;
  rvc_form_t                 form;

  always_comb begin
    taken_forms = '0;
    fused_first_rvc = 1'b0;
    fused_second_rvc = 1'b0;
    for (int lane = 0; lane < lvf_pkg::DELIVER_LANES; lane++) begin
      form = rvc_form(dlv_raw[lane][15:0]);
      if (rst_n && dlv_valid[lane] && dlv_ready && !dlv_exc_valid[lane]) begin
        if (dlv_rvc[lane] && form != RVC_NONE) taken_forms[form] = 1'b1;
        if (dlv_fusion[lane] != '0 && dlv_rvc[lane]) fused_first_rvc = 1'b1;
        if (dlv_fusion[lane] != '0 && dlv_rvc2[lane]) fused_second_rvc = 1'b1;
      end
    end
  end

  // Quadrant 0
  rvc_addi4spn :
  cover property (taken_forms[RVC_ADDI4SPN]);
  rvc_fld :
  cover property (taken_forms[RVC_FLD]);
  rvc_lw :
  cover property (taken_forms[RVC_LW]);
  rvc_ld :
  cover property (taken_forms[RVC_LD]);
  rvc_fsd :
  cover property (taken_forms[RVC_FSD]);
  rvc_sw :
  cover property (taken_forms[RVC_SW]);
  rvc_sd :
  cover property (taken_forms[RVC_SD]);

  // Quadrant 1
  rvc_addi :
  cover property (taken_forms[RVC_ADDI]);
  rvc_addiw :
  cover property (taken_forms[RVC_ADDIW]);
  rvc_li :
  cover property (taken_forms[RVC_LI]);
  rvc_addi16sp :
  cover property (taken_forms[RVC_ADDI16SP]);
  rvc_lui :
  cover property (taken_forms[RVC_LUI]);
  rvc_srli :
  cover property (taken_forms[RVC_SRLI]);
  rvc_srai :
  cover property (taken_forms[RVC_SRAI]);
  rvc_andi :
  cover property (taken_forms[RVC_ANDI]);
  rvc_sub :
  cover property (taken_forms[RVC_SUB]);
  rvc_xor :
  cover property (taken_forms[RVC_XOR]);
  rvc_or :
  cover property (taken_forms[RVC_OR]);
  rvc_and :
  cover property (taken_forms[RVC_AND]);
  rvc_subw :
  cover property (taken_forms[RVC_SUBW]);
  rvc_addw :
  cover property (taken_forms[RVC_ADDW]);
  rvc_j :
  cover property (taken_forms[RVC_J]);
  rvc_beqz :
  cover property (taken_forms[RVC_BEQZ]);
  rvc_bnez :
  cover property (taken_forms[RVC_BNEZ]);

  // Quadrant 2
  rvc_slli :
  cover property (taken_forms[RVC_SLLI]);
  rvc_fldsp :
  cover property (taken_forms[RVC_FLDSP]);
  rvc_lwsp :
  cover property (taken_forms[RVC_LWSP]);
  rvc_ldsp :
  cover property (taken_forms[RVC_LDSP]);
  rvc_jr :
  cover property (taken_forms[RVC_JR]);
  rvc_mv :
  cover property (taken_forms[RVC_MV]);
  rvc_ebreak :
  cover property (taken_forms[RVC_EBREAK]);
  rvc_jalr :
  cover property (taken_forms[RVC_JALR]);
  rvc_add :
  cover property (taken_forms[RVC_ADD]);
  rvc_fsdsp :
  cover property (taken_forms[RVC_FSDSP]);
  rvc_swsp :
  cover property (taken_forms[RVC_SWSP]);
  rvc_sdsp :
  cover property (taken_forms[RVC_SDSP]);

  // Fused pairs with a compressed half
  rvc_fused_first :
  cover property (fused_first_rvc);
  rvc_fused_second :
  cover property (fused_second_rvc);

endmodule
