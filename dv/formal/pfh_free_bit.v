// Free bit for the proofs

module pfh_free_bit (
    output wire value
);

  assign value = $anyseq;

endmodule
