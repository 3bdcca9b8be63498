// Hit counts of the test plan's cover points, printed once at the end of a run
package tb_cover_pkg;

  int unsigned hits[string];
  bit printed;

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // The coverage report sums these lines over every test log. The count
  // line comes first so that a run that hit nothing still shows its block.
  function automatic void print();
    if (printed) return;
    printed = 1'b1;
    $display("COVERS %0d", hits.num());
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction

endpackage
