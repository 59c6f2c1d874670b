// Read by slang only, never simulated. Each bound instance reports its wrapper shape as an
// elaboration note, which the run script collects for the shipped build.
module dj_ram_report #(
    parameter string KIND = "",
    parameter int unsigned DEPTH = 0,
    parameter int unsigned WIDTH = 0,
    parameter bit WRITE_MASK = 1'b1
) ();

  $info("RAM %s %0d %0d %0d %m", KIND, DEPTH, WIDTH, WRITE_MASK);

endmodule

bind dj_ram_1r1w dj_ram_report #(
    .KIND      ("1r1w"),
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .WRITE_MASK(WRITE_MASK)
) u_ram_report ();

bind dj_ram_1rw dj_ram_report #(
    .KIND ("1rw"),
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_report ();
