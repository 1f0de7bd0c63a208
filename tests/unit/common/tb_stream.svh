// Tagged stream replay (+vectors=FILE) of a unit bench that holds its unit's context, included
// in the module after tb_report.svh: "T <title>" names what follows, "L ..." loads the
// context, a STEP_TAG line is one clock cycle, "E" ends the file. The module declares
// STEP_TAG and TITLE_KIND (what a title names) and provides load_line and step_line, which
// read their line's fields from vector_file.

integer vector_file;
integer step_count;  // step lines so far; step_line counts them
integer title_count;
reg [8*48-1:0] stream_title;

// A mismatch at the present step
task automatic report_step(input string name, input [63:0] observed, input [63:0] expected);
  report_failure($sformatf(
                 "FAIL %0s: %0s %0s step %0d: %0s = %0h, expected %0h",
                 BENCH_NAME,
                 TITLE_KIND,
                 stream_title,
                 step_count,
                 name,
                 observed,
                 expected
                 ));
endtask

task automatic replay_stream;
  reg [8*8-1:0] line_tag;
  reg done;
  begin
    step_count = 0;
    title_count = 0;
    stream_title = "none";
    done = 1'b0;
    open_vectors(vector_file);
    while (!done) begin
      if ($fscanf(vector_file, "%s", line_tag) != 1)
        fatal_failure("vector file ends without its end line");
      if (line_tag == "T") begin
        if ($fscanf(vector_file, "%s", stream_title) != 1)
          fatal_failure($sformatf("unparsed title line after step %0d", step_count));
        title_count = title_count + 1;
      end else if (line_tag == "L") begin
        load_line();
      end else if (line_tag == STEP_TAG) begin
        step_line();
      end else if (line_tag == "E") begin
        done = 1'b1;
      end else begin
        fatal_failure($sformatf("unknown line tag %0s after step %0d", line_tag, step_count));
      end
    end
    $fclose(vector_file);
  end
endtask
