// Deadline-order pick: the requesting job that comes before every other job
// that requests or reserves the engine, by pulses left and then by age
module kr_sched_grant #(
    parameter  int unsigned JOBS     = 8,
    parameter  int unsigned REMAIN_W = 3,
    localparam int unsigned JOB_W    = $clog2(JOBS)
) (
    input  logic [ JOBS-1:0]               request,
    input  logic [ JOBS-1:0]               reserve,
    input  logic [ JOBS-1:0][REMAIN_W-1:0] remain,
    input  logic [ JOBS-1:0][    JOBS-1:0] older,
    output logic                           grant_valid,
    output logic [JOB_W-1:0]               grant_index
);

  logic [JOBS-1:0] first;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      first[i] = request[i];
      for (int j = 0; j < JOBS; j++) begin
        if ((j != i) && (request[j] || reserve[j])) begin
          if (!((remain[i] < remain[j]) || ((remain[i] == remain[j]) && older[i][j]))) begin
            first[i] = 1'b0;
          end
        end
      end
    end
  end

  // The order is strict, so at most one job is first
  always_comb begin
    grant_valid = |first;
    grant_index = '0;
    for (int i = 0; i < JOBS; i++) begin
      if (first[i]) begin
        grant_index = grant_index | JOB_W'(i);
      end
    end
  end

endmodule
