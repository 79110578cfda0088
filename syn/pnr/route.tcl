# Elwha-DBA detailed routing threads

# Route on ELW_ROUTE_THREADS threads, since the detailed router's memory
# grows with its threads
set_thread_count $::env(ELW_ROUTE_THREADS)
puts "elw: detailed routing on $::env(ELW_ROUTE_THREADS) threads"
