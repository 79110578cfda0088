# Elwha-DBA detailed routing threads and tiles

# Route on ELW_ROUTE_THREADS threads
set_thread_count $::env(ELW_ROUTE_THREADS)
puts "elw: detailed routing on $::env(ELW_ROUTE_THREADS) threads"

# Count the router's tiles of 7 by 7 global routing cells. The router keeps
# every tile of one checkerboard class in memory until the class is written
# back, so its peak memory follows the tiles of a class, not the threads.
set grid [[ord::get_db_block] getGCellGrid]
set columns [expr {([llength [$grid getGridX]] + 6) / 7}]
set rows [expr {([llength [$grid getGridY]] + 6) / 7}]
set tiles [expr {$columns * $rows}]
set die [[ord::get_db_block] getDieArea]
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
set area [expr {double([$die dx]) * [$die dy] / $microns / $microns}]
puts [format "elw: die %.0f um2, %d router tiles, up to %d in one class" \
  $area $tiles [expr {min(1024, ($columns + 1) / 2 * (($rows + 1) / 2))}]]
