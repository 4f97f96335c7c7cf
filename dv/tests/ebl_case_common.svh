// ============================================================================
// ebl_case_common.svh : case bookkeeping of the top-level tests
// ============================================================================

  string case_name;
  int    case_errors;

  // ==========================================================================
  // Case bookkeeping
  // ==========================================================================

  // case from +case, or first_case without it
  function automatic void case_select(string first_case);
    if (!$value$plusargs("case=%s", case_name)) case_name = first_case;
    tb_top.test_name = case_name;
  endfunction

  task automatic case_begin(string name);
    case_name   = name;
    case_errors = error_count;
    note($sformatf("case %s", name));
  endtask

  task automatic case_end();
    $display("EBL_CASE %s %s", case_name, error_count == case_errors ? "PASS" : "FAIL");
  endtask

  // every response of the request carries the wanted code
  function automatic bit all_resp(ebl_axi_req req, bit [1:0] want);
    if (req.resp.size() == 0) return 0;
    foreach (req.resp[i]) if (req.resp[i] != want) return 0;
    return 1;
  endfunction
