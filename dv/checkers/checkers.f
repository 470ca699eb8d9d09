// Reference checkers bound into the RTL units of every simulation build
