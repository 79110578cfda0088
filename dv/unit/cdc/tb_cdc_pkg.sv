// Clock-crossing bench records

package tb_cdc_pkg;

  // Records taken by a crossing, in order, each waiting until it arrives. A
  // reset of either pin dooms the records waiting and those that the source
  // takes before it can have seen the reset. A doomed record may still arrive
  // until the destination can have seen the reset, and is dropped otherwise.
  class record_list #(
      int WIDTH = 32
  );
    typedef struct {
      logic [WIDTH-1:0] value;
      bit doomed;
      time doomed_at;
    } record_t;

    record_t records[$];
    time reset_at = 0;
    int dropped = 0;

    // Doom every record waiting at a reset pin's fall
    function void reset(time now);
      reset_at = now;
      foreach (records[i]) begin
        if (!records[i].doomed) begin
          records[i].doomed = 1'b1;
          records[i].doomed_at = now;
        end
      end
    endfunction

    // Add a record taken within the source's grace after a reset as doomed
    function void add(logic [WIDTH-1:0] value, time now, time source_grace);
      bit doomed = reset_at > 0 && now - reset_at < source_grace;
      records.push_back('{value: value, doomed: doomed, doomed_at: now});
    endfunction

    // Skip the doomed records before the one that arrived, and return a
    // failure for a record lost, never sent, sent twice or arriving after the
    // destination saw a reset
    function void arrive(logic [WIDTH-1:0] value, time now, time destination_grace,
                         ref string failures[$]);
      while (records.size() > 0 && records[0].value != value) begin
        if (!records[0].doomed) failures.push_back($sformatf("record %0d lost", records[0].value));
        dropped++;
        void'(records.pop_front());
      end
      if (records.size() == 0) begin
        failures.push_back($sformatf("%0d arrived stale, twice or never sent", value));
      end else begin
        if (records[0].doomed && now - records[0].doomed_at >= destination_grace) begin
          failures.push_back($sformatf("%0d from before a reset arrived after the reset", value));
        end
        void'(records.pop_front());
      end
    endfunction

    // Drop the doomed records left and return a failure for any other
    function void settle(ref string failures[$]);
      foreach (records[i]) begin
        if (!records[i].doomed) failures.push_back($sformatf("record %0d lost", records[i].value));
      end
      dropped += records.size();
      records.delete();
    endfunction
  endclass

endpackage
