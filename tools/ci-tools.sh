# Simulation, synthesis and equivalence commands that .ci/run needs on PATH; neither apt nor pip provides them
TEAM_TOOLS="poppy gatesyn eqcheck"
