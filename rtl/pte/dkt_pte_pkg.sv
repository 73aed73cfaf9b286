package dkt_pte_pkg;
  import dkt_pkg::*;

  localparam logic [PBMT_W-1:0] PBMT_PMA = 2'd0;
  localparam logic [PBMT_W-1:0] PBMT_RESERVED = 2'd3;
  localparam logic [PAGES_IN_64K_W-1:0] NAPOT_64K = 4'b1000;

  localparam int unsigned SV39X4_GPPN_W = SV39X4_GPA_W - PAGE_OFFSET_W;

  typedef struct packed {
    logic n;
    logic [PBMT_W-1:0] pbmt;
    logic [6:0] reserved;
    logic [PPN_W-1:0] ppn;
    logic [1:0] rsw;
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic v;
  } pte_t;

  typedef struct packed {
    resp_status_e status;
    logic [EXC_W-1:0] cause;
  } access_check_t;

  // structural outcome of one pte beat
  typedef struct packed {
    logic fault;
    fault_class_e fault_class;
    logic leaf;
    page_size_e size;
    logic [PPN_W-1:0] page;
  } pte_result_t;

  // checks read only the pte and address bits that apply to them
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [EXC_W-1:0] cause_for(resp_status_e status, access_e access);
    unique case (status)
      RESP_PAGE_FAULT:
      return access == ACC_STORE ? EXC_STORE_PAGE :
             access == ACC_EXEC ? EXC_INST_PAGE : EXC_LOAD_PAGE;
      RESP_GUEST_PAGE_FAULT:
      return access == ACC_STORE ? EXC_STORE_GUEST_PAGE :
             access == ACC_EXEC ? EXC_INST_GUEST_PAGE : EXC_LOAD_GUEST_PAGE;
      RESP_ACCESS_FAULT:
      return access == ACC_STORE ? EXC_STORE_ACCESS :
             access == ACC_EXEC ? EXC_INST_ACCESS : EXC_LOAD_ACCESS;
      default: return '0;
    endcase
  endfunction

  // vs-stage (or single-stage s) leaf permission for one access
  function automatic logic vs_allows(vs_perm_t perm, access_e access, logic priv_s, logic sum,
                                     logic mxr, logic hlvx);
    logic readable;
    logic user_ok;
    readable = hlvx ? perm.x : (perm.r || (mxr && perm.x));
    user_ok  = priv_s ? (!perm.u || (sum && access != ACC_EXEC)) : perm.u;
    unique case (access)
      ACC_LOAD:  return user_ok && readable;
      ACC_STORE: return user_ok && perm.w && perm.d;
      default:   return user_ok && perm.x;
    endcase
  endfunction

  // vs permission class of one access
  function automatic vs_need_t vs_need(access_e access, logic priv_s, logic sum, logic mxr,
                                       logic hlvx);
    int unsigned user;
    int unsigned right;
    user = !priv_s ? VS_USER_U : (sum && access != ACC_EXEC) ? VS_USER_S_SUM : VS_USER_S;
    right = access == ACC_STORE ? VS_RIGHT_WRITE
          : (access == ACC_EXEC || hlvx) ? VS_RIGHT_EXEC
          : mxr ? VS_RIGHT_READ_EXEC : VS_RIGHT_READ;
    return vs_need_t'(1) << (user * VS_RIGHT_CLASSES + right);
  endfunction

  // Each class is checked through vs_allows with an access that stands for it. An HLVX load
  // stands for the execute right, because it needs X and follows the user rule of a load.
  function automatic logic vs_need_allows(vs_need_t need, vs_perm_t perm);
    logic allowed;
    allowed = 1'b0;
    for (int unsigned user = 0; user < VS_USER_CLASSES; user++) begin
      for (int unsigned right = 0; right < VS_RIGHT_CLASSES; right++) begin
        allowed |= need[user*VS_RIGHT_CLASSES+right]
                && vs_allows(perm, right == VS_RIGHT_WRITE ? ACC_STORE : ACC_LOAD,
                             user != VS_USER_U, user == VS_USER_S_SUM,
                             right == VS_RIGHT_READ_EXEC, right == VS_RIGHT_EXEC);
      end
    end
    return allowed;
  endfunction

  // g-stage leaf permission, the u bit is a structural check
  function automatic logic g_allows(g_perm_t perm, access_e access, logic mxr, logic hlvx);
    unique case (access)
      ACC_LOAD:  return hlvx ? perm.x : (perm.r || (mxr && perm.x));
      ACC_STORE: return perm.w && perm.d;
      default:   return perm.x;
    endcase
  endfunction

  // g-stage check of the implicit read of a vs pte, mxr does not apply
  function automatic logic g_allows_implicit(g_perm_t perm);
    return perm.r;
  endfunction

  // per-request check of a walk result in walk order
  function automatic access_check_t check_access(
      fault_point_e fault_point, fault_class_e fault_class, vs_perm_t vs_perm, g_perm_t g_perm,
      logic vs_active, logic g_active, access_e access, logic priv_s, logic sum, logic mxr,
      logic vmxr, logic hlvx);
    access_check_t check;
    resp_status_e  status;
    status = RESP_OK;
    if (fault_point == FAULT_AT_VS) begin
      status = fault_class == FAULT_ACCESS ? RESP_ACCESS_FAULT :
               fault_class == FAULT_GUEST_PAGE ? RESP_GUEST_PAGE_FAULT : RESP_PAGE_FAULT;
    end else if (vs_active && !vs_allows(vs_perm, access, priv_s, sum, mxr || vmxr, hlvx)) begin
      status = RESP_PAGE_FAULT;
    end else if (fault_point == FAULT_AT_FINAL_G) begin
      status = fault_class == FAULT_ACCESS ? RESP_ACCESS_FAULT : RESP_GUEST_PAGE_FAULT;
    end else if (g_active && !g_allows(g_perm, access, mxr, hlvx)) begin
      status = RESP_GUEST_PAGE_FAULT;
    end
    check.status = status;
    check.cause  = cause_for(status, access);
    return check;
  endfunction

  // page sizes and masks
  function automatic page_size_e level_size(logic [LEVEL_W-1:0] level);
    unique case (level)
      LEVEL_W'(0): return SIZE_4K;
      LEVEL_W'(1): return SIZE_2M;
      LEVEL_W'(2): return SIZE_1G;
      default: return SIZE_512G;
    endcase
  endfunction

  // low page-number bits that lie inside a page of the given size
  function automatic logic [PPN_W-1:0] page_offset_mask(page_size_e size);
    unique case (size)
      SIZE_4K:  return '0;
      SIZE_64K: return PPN_W'({PAGES_IN_64K_W{1'b1}});
      SIZE_2M:  return PPN_W'({PAGES_IN_2M_W{1'b1}});
      SIZE_1G:  return PPN_W'({PAGES_IN_1G_W{1'b1}});
      default:  return PPN_W'({PAGES_IN_512G_W{1'b1}});
    endcase
  endfunction

  function automatic logic [PPN_W-1:0] page_base(logic [PPN_W-1:0] ppn, page_size_e size);
    return ppn & ~page_offset_mask(size);
  endfunction

  function automatic page_size_e smaller_size(page_size_e first, page_size_e second);
    return first < second ? first : second;
  endfunction

  // the leaf's page number with the offset bits taken from the page being translated
  function automatic logic [PPN_W-1:0] leaf_page(logic [PPN_W-1:0] leaf_ppn, logic [PPN_W-1:0] page,
                                                 page_size_e size);
    logic [PPN_W-1:0] mask;
    mask = page_offset_mask(size);
    return (leaf_ppn & ~mask) | (page & mask);
  endfunction

  function automatic logic superpage_misaligned(logic [PPN_W-1:0] ppn, logic [LEVEL_W-1:0] level);
    unique case (level)
      LEVEL_W'(0): return 1'b0;
      LEVEL_W'(1): return ppn[PAGES_IN_2M_W-1:0] != '0;
      LEVEL_W'(2): return ppn[PAGES_IN_1G_W-1:0] != '0;
      default: return ppn[PAGES_IN_512G_W-1:0] != '0;
    endcase
  endfunction

  // a gpa page beyond the x4 range of the g stage
  function automatic logic gpa_out_of_range(logic [PPN_W-1:0] gpa_ppn, logic sv48x4);
    if (sv48x4) begin
      return gpa_ppn[PPN_W-1:GPPN_W] != '0;
    end
    return gpa_ppn[PPN_W-1:SV39X4_GPPN_W] != '0;
  endfunction

  // faults that do not depend on the access, for a pte of either stage
  function automatic logic pte_malformed(pte_t pte, logic [LEVEL_W-1:0] level, logic g_stage);
    logic leaf;
    logic fault;
    leaf  = pte.r || pte.x;
    fault = !pte.v || (pte.w && !pte.r) || pte.reserved != '0 || pte.pbmt == PBMT_RESERVED;
    if (!leaf) begin
      fault |= pte.pbmt != PBMT_PMA || pte.n || pte.d || pte.a || pte.u || level == '0;
    end else begin
      fault |= !pte.a;
      fault |= g_stage && !pte.u;
      fault |= pte.n && (level != '0 || pte.ppn[PAGES_IN_64K_W-1:0] != NAPOT_64K);
      fault |= superpage_misaligned(pte.ppn, level);
    end
    return fault;
  endfunction

  function automatic page_size_e pte_size(pte_t pte, logic [LEVEL_W-1:0] level);
    return pte.n ? SIZE_64K : level_size(level);
  endfunction

  // effective memory type, a vs type other than pma wins over the g type
  function automatic logic [PBMT_W-1:0] combine_pbmt(logic [PBMT_W-1:0] vs_pbmt,
                                                     logic [PBMT_W-1:0] g_pbmt);
    return vs_pbmt != PBMT_PMA ? vs_pbmt : g_pbmt;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
