// ============================================================================
// uod_reg_access.vh : register port access decode functions
// ============================================================================

// Included inside a register group, which provides reg_write, reg_read and
// reg_addr.
function automatic write_at;
  input [7:0] address;
  begin
    write_at = reg_write & (reg_addr == address);
  end
endfunction

function automatic read_at;
  input [7:0] address;
  begin
    read_at = reg_read & (reg_addr == address);
  end
endfunction
