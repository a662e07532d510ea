package mst_types_pkg;

  typedef bit [7:0] bytes_t[$];

endpackage
