// Base environment: holds agents and scoreboards, starts them and collects their final checks
// and check counts.
class idscp_dv_env;

  string              name;
  idscp_dv_agent      agents     [$];
  idscp_dv_scoreboard scoreboards[$];

  function new(string name);
    this.name = name;
  endfunction

  function void add_agent(idscp_dv_agent agent);
    agents.push_back(agent);
  endfunction

  function void add_scoreboard(idscp_dv_scoreboard sb);
    scoreboards.push_back(sb);
  endfunction

  virtual task start();
    foreach (agents[i]) agents[i].start();
    foreach (scoreboards[i]) begin
      automatic idscp_dv_scoreboard sb = scoreboards[i];
      fork
        sb.run();
      join_none
    end
  endtask

  virtual function void final_check();
    foreach (agents[i]) agents[i].final_check();
    foreach (scoreboards[i]) scoreboards[i].final_check();
  endfunction

  function int unsigned total_checks();
    int unsigned total = 0;
    foreach (scoreboards[i]) total += scoreboards[i].checks;
    return total;
  endfunction

endclass
