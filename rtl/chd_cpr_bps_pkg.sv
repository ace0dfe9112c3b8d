// Blind phase search ring tables

package chd_cpr_bps_pkg;

  localparam int RingTableBits = 7;

  typedef logic [8:0] ring_weight_t;
  typedef ring_weight_t ring_table_t[1<<RingTableBits];

  // Entry i holds |c| cos(delta) / 4 at delta = 4i + 2 in units of 2 pi / 4096
  function automatic ring_table_t ring_table(real radius);
    ring_table_t entries;
    for (int index = 0; index < (1 << RingTableBits); index++) begin
      entries[index] = ring_weight_t'($rtoi(
          $floor(
              radius * $cos(2.0 * 3.14159265358979323846 * (4.0 * index + 2.0) / 4096.0) / 4.0 + 0.5
          )
      ));
    end
    return entries;
  endfunction

  localparam ring_table_t InnerTable = ring_table(256.0 * 1.41421356237309504880);
  localparam ring_table_t MiddleTable = ring_table(256.0 * 3.16227766016837933200);
  localparam ring_table_t OuterTable = ring_table(256.0 * 4.24264068711928514641);

endpackage
