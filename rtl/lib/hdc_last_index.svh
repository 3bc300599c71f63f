// Highest set bit of a mask, for the bodies of modules that declare index_mask_t and index_t.

// The mask width must be a power of two, so that the tree halves evenly
function automatic index_t last_index(index_mask_t mask);
  index_mask_t found;
  index_t      index[$bits(index_mask_t)];
  found = mask;
  for (int leaf = 0; leaf < $bits(index_mask_t); leaf++) begin
    index[leaf] = index_t'(leaf);
  end
  for (int width = $bits(index_mask_t) / 2; width >= 1; width = width / 2) begin
    for (int node = 0; node < width; node++) begin
      index[node] = found[2*node+1] ? index[2*node+1] : index[2*node];
      found[node] = found[2*node] || found[2*node+1];
    end
  end
  return index[0];
endfunction
