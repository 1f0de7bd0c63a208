// Vector replay of a datapath unit testbench, included inside its module (it brings
// tb_report.svh). The file (+vectors=FILE) holds one vector a line, a tag and its fields,
// and ends with "END <count>"; one vector is applied at each falling edge of clk. The
// module declares BENCH_NAME, FIELDS (the most fields a vector has) and clk, and provides
// apply_vector, which drives the unit from field[] and checks it with check.

localparam MAX_REPORTS = 20;

integer error_count;
integer vector_file;
integer vector_count;
string vector_tag;
string input_names;  // names of the leading fields, the inputs, for mismatch reports
string vector_text;  // the inputs as text where they are not plain fields (input_names "")
string replay_note;  // appended to the verdict line's counts
reg signed [63:0] field[0:FIELDS-1];

`include "tb_report.svh"

// "NAME=value" for the vector's leading fields, from their names separated by spaces
function automatic string field_text(input string names);
  string  text;
  integer start;
  integer index;
  integer position;
  begin
    text  = "";
    start = 0;
    index = 0;
    for (position = 0; position <= names.len(); position = position + 1) begin
      if (position == names.len() || names.substr(position, position) == " ") begin
        if (position > start) begin
          if (index > 0) text = {text, " "};
          text  = {text, $sformatf("%0s=%0d", names.substr(start, position - 1), field[index])};
          index = index + 1;
        end
        start = position + 1;
      end
    end
    field_text = text;
  end
endfunction

task automatic check(input string name, input signed [63:0] got, input signed [63:0] expected);
  string inputs;
  begin
    if (got !== expected) begin
      if (input_names == "") inputs = vector_text;
      else inputs = field_text(input_names);
      report_failure($sformatf(
                     "FAIL %0s: vector %0d (%0s) %0s = %0d, expected %0d; %0s",
                     BENCH_NAME,
                     vector_count + 1,
                     vector_tag,
                     name,
                     got,
                     expected,
                     inputs
                     ));
    end
  end
endtask

task automatic read_fields(input integer count);
  integer index;
  reg signed [63:0] value;
  begin
    for (index = 0; index < count; index = index + 1) begin
      if ($fscanf(vector_file, "%d", value) != 1)
        fatal_failure($sformatf(
                      "unparsed field %0d of vector %0d (%0s)", index, vector_count + 1, vector_tag
                      ));
      field[index] = value;
    end
  end
endtask

// Every vector up to the END line, whose count must match the vectors read. With
// fields_per_vector above 0 the replay reads that many fields of each vector before
// apply_vector; with 0, apply_vector reads its own (read_fields) and sets vector_text.
task automatic replay_vectors(input string names, input integer fields_per_vector);
  integer declared;
  reg done;
  begin
    error_count = 0;
    vector_count = 0;
    input_names = names;
    vector_text = "";
    replay_note = "";
    declared = -1;
    done = 1'b0;
    open_vectors(vector_file);
    while (!done) begin
      @(negedge clk);
      if ($fscanf(vector_file, "%s", vector_tag) != 1)
        fatal_failure($sformatf("vector file ends without END after %0d vectors", vector_count));
      if (vector_tag == "END") begin
        if ($fscanf(vector_file, "%d", declared) != 1) declared = -1;
        done = 1'b1;
      end else begin
        if (fields_per_vector > 0) read_fields(fields_per_vector);
        apply_vector();
        vector_count = vector_count + 1;
      end
    end
    $fclose(vector_file);
    if (declared != vector_count || vector_count == 0)
      fatal_failure($sformatf("%0d vectors read, END line declares %0d", vector_count, declared));
  end
endtask

// Verdict line: "(PARAMETERS, N vectors)", or "(N vectors)" without parameters
task automatic finish_replay(input string parameters);
  string counts;
  begin
    counts = $sformatf("%0d vectors%0s", vector_count, replay_note);
    if (parameters == "") finish_test({"(", counts, ")"});
    else finish_test({"(", parameters, ", ", counts, ")"});
  end
endtask
