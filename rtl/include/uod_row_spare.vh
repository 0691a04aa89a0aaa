// ============================================================================
// uod_row_spare.vh : spare row of the winning repair entry
// ============================================================================

// Included inside a row unit module after uod_geom.vh. Among hard entries,
// and among soft entries, the highest index wins.
function automatic [UOD_SPARE_W-1:0] top_hard;
  input [UOD_NUM_HARD-1:0] hit;
  integer i;
  begin
    top_hard = {UOD_SPARE_W{1'b0}};
    for (i = 0; i < UOD_NUM_HARD; i = i + 1) begin
      if (hit[i]) top_hard = i[UOD_SPARE_W-1:0];
    end
  end
endfunction

function automatic [UOD_SPARE_W-1:0] top_soft;
  input [UOD_NUM_SOFT-1:0] hit;
  integer i;
  begin
    top_soft = UOD_NUM_HARD[UOD_SPARE_W-1:0];
    for (i = 0; i < UOD_NUM_SOFT; i = i + 1) begin
      if (hit[i]) top_soft = UOD_NUM_HARD[UOD_SPARE_W-1:0] + i[UOD_SPARE_W-1:0];
    end
  end
endfunction
