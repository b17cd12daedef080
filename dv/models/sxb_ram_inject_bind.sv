// Injection helper in every RAM wrapper
bind sxb_ram_sp sxb_ram_inject #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_inject ();
