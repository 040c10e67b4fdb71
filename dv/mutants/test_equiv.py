"""Controls of the equivalence check: a changed register input and a changed array write must
fail, and a module against itself must pass. From reset, a count that is never read while it is
idle may differ, and a count that is read may not."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import equiv  # noqa: E402

REGISTER = """module probe (input logic clk_i, input logic rst_ni, input logic [7:0] d_i,
                output logic [7:0] q_o);
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) q_o <= '0;
    else q_o <= d_i;
endmodule
"""

ARRAY = """module probe (input logic clk_i, input logic [7:0] d_i [4], output logic [7:0] q_o);
  logic [7:0] word_q [4];
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 4; i++) word_q[i] <= d_i[i];
  end
  assign q_o = word_q[0] ^ word_q[3];
endmodule
"""

CASES = {
    "register_same": (REGISTER, REGISTER, "PASS"),
    "register_inverted": (REGISTER, REGISTER.replace("q_o <= d_i;", "q_o <= ~d_i;"), "FAIL"),
    "array_same": (ARRAY, ARRAY, "PASS"),
    "array_extra_write": (ARRAY, ARRAY.replace("word_q[i] <= d_i[i];",
                                               "word_q[i] <= d_i[i];\n    word_q[0] <= 8'h5a;"),
                          "FAIL"),
}


@pytest.mark.parametrize("name", sorted(CASES))
def test_control(name, tmp_path):
    gold_text, gate_text, expected = CASES[name]
    assert gold_text != gate_text or expected == "PASS"
    (tmp_path / "gold.sv").write_text(gold_text)
    (tmp_path / "gate.sv").write_text(gate_text)
    job = tmp_path / "probe.eqy"
    job.write_text(equiv.config(equiv.script([], [str(tmp_path / "gold.sv")], "probe", []),
                                equiv.script([], [str(tmp_path / "gate.sv")], "probe", []), 5))
    status = equiv.run_eqy(tmp_path, job, 1, 300)
    assert status.split()[0] == expected, (tmp_path / "eqy.log").read_text()[-2000:]


# A job timer like the turnaround wait: the count is read only while the job is pending.
TIMER = """module probe (input logic clk_i, input logic rst_ni, input logic start_i,
                output logic launch_o);
  logic       pending_q;
  logic [2:0] count_q;
  assign launch_o = pending_q && (count_q == '0);
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else begin
      if (pending_q && (count_q != '0)) count_q <= count_q - 3'd1;
      if (launch_o) pending_q <= 1'b0;
      if (start_i) begin
        pending_q <= 1'b1;
        count_q   <= 3'd5;
      end
    end
endmodule
"""

RESET_CASES = {
    "timer_idle_count": (TIMER, TIMER.replace("if (pending_q && (count_q", "if (pending_q || (count_q"),
                         "PASS"),
    "timer_step": (TIMER, TIMER.replace("count_q - 3'd1", "count_q - 3'd2"), "FAIL"),
    "timer_reset_value": (TIMER, TIMER.replace("count_q   <= '0;", "count_q   <= 3'd1;")
                          .replace("pending_q <= 1'b0;\n      count_q", "pending_q <= 1'b1;\n      count_q"),
                          "FAIL"),
}


@pytest.mark.parametrize("name", sorted(RESET_CASES))
def test_from_reset(name, tmp_path):
    gold_text, gate_text, expected = RESET_CASES[name]
    assert gold_text != gate_text
    (tmp_path / "gold.sv").write_text(gold_text)
    (tmp_path / "gate.sv").write_text(gate_text)
    status = equiv.prove_from_reset(
        tmp_path, equiv.side_script([], [str(tmp_path / "gold.sv")], "probe", [], "gold"),
        equiv.side_script([], [str(tmp_path / "gate.sv")], "probe", [], "gate"), "probe", "rst_ni", 300)
    assert status.split()[0] == expected, (tmp_path / "eqy.log").read_text()[-2000:]
