// Random operation word of a given kind

function automatic logic [`ARD_OPB_W-1:0] random_op(bit [`ARD_OP_W-1:0] kind);
  logic [`ARD_OPB_W-1:0] op;
  for (int word = 0; word < (`ARD_OPB_W + 31) / 32; word++) begin
    op = (op << 32) | `ARD_OPB_W'($urandom());
  end
  `ARD_OPB_KIND(op) = kind;
  return op;
endfunction
