bind hw_inf hw_error_cover u_error_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_valid(inf_err_valid),
    .err_code (inf_err_code)
);
