// Ingest fill probe
package lr_tb_probe_pkg;
  bit ingest_full[4];
  int ingest_probes[4];
endpackage

// Publish the full flag of one port's ingest queue, which the status rate test needs to tell the
// windows in which the queue filled. The port is the index of the report unit's port generate
// block in the instance path.
module lr_tb_ingest_probe (
    input logic full
);
  int port = -1;

  initial begin : find_port
    string path;
    path = $sformatf("%m");
    for (int k = 0; k + 7 < path.len(); k++)
    if (path.substr(k, k + 6) == "g_port[") port = path.getc(k + 7) - "0";
    if (port >= 0 && port < 4) lr_tb_probe_pkg::ingest_probes[port]++;
    else $display("ERROR: ingest probe at %s names no port", path);
  end

  always @(full) if (port >= 0 && port < 4) lr_tb_probe_pkg::ingest_full[port] = full;
endmodule

bind lr_rpt_ingest lr_tb_ingest_probe u_tb_ingest_probe (.full(full));
