// Arua-PTV slang lint waivers, one option per line with its reason
