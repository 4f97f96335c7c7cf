// ============================================================================
// ebl_walk_pages.svh : one 2 MB region a walk, by function and page
// ============================================================================

  function automatic addr_t va_of(int f, int page);
    return VA + addr_t'(f) * 64'h10_0000_0000 + addr_t'(page) * 64'h20_0000;
  endfunction

  function automatic addr_t pa_of(int f, int page);
    return phys + addr_t'(f) * 64'h4_0000 + addr_t'(page % 64) * 4096;
  endfunction
