// Line address compare over a set of entries
module kn_flk_match #(
    parameter integer ENTRIES = 64,
    parameter integer ADDR_W  = 34
) (
    entry_addrs,
    addr,
    match
);

  input wire [ENTRIES*ADDR_W-1:0] entry_addrs;
  input wire [ADDR_W-1:0] addr;
  output wire [ENTRIES-1:0] match;

  genvar entry;

  // Compare every entry with the address
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign match[entry] = entry_addrs[entry*ADDR_W+:ADDR_W] == addr;
    end
  endgenerate

endmodule
