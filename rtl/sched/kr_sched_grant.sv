// Deadline-order pick: the requesting job that comes before every other
// requesting job, by pulses left and then by age, as a one-hot vector
module kr_sched_grant #(
    parameter int unsigned JOBS     = 8,
    parameter int unsigned REMAIN_W = 3
) (
    input  logic [JOBS-1:0]               request,
    input  logic [JOBS-1:0][REMAIN_W-1:0] remain,
    input  logic [JOBS-1:0][    JOBS-1:0] older,
    output logic                          grant_valid,
    output logic [JOBS-1:0]               grant_onehot
);

  logic [JOBS-1:0] first;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      first[i] = request[i];
      for (int j = 0; j < JOBS; j++) begin
        if ((j != i) && request[j]) begin
          if (!((remain[i] < remain[j]) || ((remain[i] == remain[j]) && older[i][j]))) begin
            first[i] = 1'b0;
          end
        end
      end
    end
  end

  // The order is strict, so at most one job is first
  assign grant_valid  = |first;
  assign grant_onehot = first;

endmodule
