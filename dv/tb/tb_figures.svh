// =============================================================================
// tb_figures.svh : measured-figure tests of tb_top
// =============================================================================

function automatic bit known_figure_test(string name);
  return 0;
endfunction
